// Walk cancellation stimulus and tests

// Phase codes of pst_walk_ctl, read only to place a cancel in a phase
localparam int WphIdle = 0;
localparam int WphS1Wait = 2;
localparam int WphS2Wait = 4;
localparam int WphRdReq = 5;
localparam int WphRdWait = 6;
localparam int WphStep = 7;
localparam int WphStepping = 8;
localparam int WphAdReq = 9;
localparam int WphAdWait = 10;
localparam int WphDone = 11;
localparam int WphFill = 12;

// Update engine states that tell a queued exclusive write from one not yet queued
localparam int AdStRdWait = 2;
localparam int AdStWrWait = 4;

// Find the context that holds the request of a slice and MSHR
function automatic int cx_ctx(int s, int m);
  for (int c = 0; c < NUM_WALKERS; c++) begin
    if (u_walk.u_ctl.w_phase[c] != WphIdle && int'(u_walk.w_slice[c]) == s &&
        int'(u_walk.w_mshr[c]) == m)
      return c;
  end
  return -1;
endfunction

// Decide whether an armed cancel rises in this cycle
function automatic bit cx_fire(int s, int m);
  int c;
  int ph;
  if (cx_kind[s][m] == CX_NONE || cx_held[s][m]) return 0;
  if (cx_kind[s][m] == CX_RESULT) return wrsp_valid[s] && int'(wrsp_mshr) == m;
  if (cx_kind[s][m] == CX_AFTER) return cx_after[s][m];
  c = cx_ctx(s, m);
  if (c < 0) return 0;
  ph = int'(u_walk.u_ctl.w_phase[c]);
  case (cx_kind[s][m])
    CX_NOW: return ph != WphFill;
    CX_PHASE: return ph == cx_phase[s][m];
    CX_RD_HELD: return ph == WphRdWait && u_walk.u_ctl.rd_v_q && int'(u_walk.u_ctl.rd_ctx_q) == c;
    CX_RD_OUT: return ph == WphRdWait && !(u_walk.u_ctl.rd_v_q && int'(u_walk.u_ctl.rd_ctx_q) == c);
    CX_AD_HELD: return ph == WphAdWait && u_walk.u_ctl.ad_v_q && int'(u_walk.u_ctl.ad_ctx_q) == c;
    CX_AD_READ: return ph == WphAdWait && int'(u_adupd.ad_state[c*3+:3]) == AdStRdWait;
    CX_AD_WRITE: return ph == WphAdWait && int'(u_adupd.ad_state[c*3+:3]) == AdStWrWait;
    CX_DONE_STALE: return ph == WphDone && u_walk.u_ctl.w_stale[c];
    CX_EXPIRED: return ph == cx_phase[s][m] && u_walk.u_ctl.w_expired[c];
    default: return 0;
  endcase
endfunction

// Drive the cancel bits
always_comb begin
  wcancel = '0;
  for (int s = 0; s < NUM_SLICES; s++) begin
    for (int m = 0; m < NMSHR; m++) wcancel[s*MSHR_SLOTS+m] = cx_held[s][m] || cx_fire(s, m);
  end
end

// Hold a raised bit until the cycle after the result, as a slice does
always @(posedge clk) begin
  if (!rst_n) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int m = 0; m < NMSHR; m++) begin
        cx_held[s][m] <= 0;
        cx_after[s][m] <= 0;
        cx_release[s][m] <= 0;
        cx_kind[s][m] <= CX_NONE;
        cx_want[s][m] <= 0;
        cx_rose[s][m] <= 0;
      end
    end
  end else begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int m = 0; m < NMSHR; m++) begin
        automatic bit result = wrsp_valid[s] && int'(wrsp_mshr) == m;
        if (wcancel[s*MSHR_SLOTS+m] && !cx_held[s][m]) begin
          cx_held[s][m] <= 1;
          if (pend_v[s][m] || result) begin
            cx_rose[s][m] <= 1;
            cx_rise[s][m] <= cycle;
          end
        end
        cx_after[s][m] <= result && cx_kind[s][m] == CX_AFTER;
        cx_release[s][m] <= result;
        if (cx_release[s][m]) begin
          cx_held[s][m] <= 0;
          cx_kind[s][m] <= CX_NONE;
          cx_want[s][m] <= 0;
          cx_rose[s][m] <= 0;
        end
      end
    end
  end
end

// Follow the cancel of every context from the ports and count the pulses
bit cx_live[NUM_WALKERS];
bit cx_gone[NUM_WALKERS];
int cx_id[NUM_WALKERS];
int cx_late = 0;
int cx_pulses = 0;
int cx_drops = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    for (int c = 0; c < NUM_WALKERS; c++) begin
      cx_live[c] = 0;
      cx_gone[c] = 0;
    end
  end else begin
    cx_pulses += walk_cancel_count;
    cx_drops += cancel_valid;
    if (rd_valid && rd_ready && cx_gone[rd_ctx]) begin
      cx_late++;
      fail($sformatf("read of context %0d handed over after its cancel", rd_ctx));
    end
    if (port_ad_valid && ad_ready && cx_gone[ad_ctx]) begin
      cx_late++;
      fail($sformatf("update of context %0d handed over after its cancel", ad_ctx));
    end
    for (int c = 0; c < NUM_WALKERS; c++) begin
      if (u_walk.alloc_take[c]) begin
        cx_live[c] = 1;
        cx_gone[c] = 0;
        for (int s = 0; s < NUM_SLICES; s++) begin
          if (wreq_valid[s] && wreq_ready[s]) cx_id[c] = s * MSHR_SLOTS + int'(wreq[s*WREQ_W+:3]);
        end
      end else if (u_walk.done_valid && int'(u_walk.done_sel) == c) begin
        cx_live[c] = 0;
      end else if (cx_live[c] && wcancel[cx_id[c]]) begin
        cx_gone[c] = 1;
      end
    end
  end
end

// Arm a cancel of the last issued walk
task automatic cx_arm(cx_kind_t kind, int want, int phase = 0);
  cx_kind[issue_slice][issue_mshr] = kind;
  cx_phase[issue_slice][issue_mshr] = phase;
  cx_want[issue_slice][issue_mshr] = want;
endtask

// Check a cancelled walk's side effects since the counts were taken
task automatic cx_expect(string name, int s, int m, int ras0, int fills0, int drops0, int drops);
  if (ras_count != ras0) fail($sformatf("%s: error event from a cancelled walk", name));
  if (s1wc_fill_count + s2wc_fill_count + ntlb_fill_count != fills0)
    fail($sformatf("%s: walk-cache fill from a cancelled walk", name));
  if (drops >= 0 && cx_drops - drops0 != drops)
    fail($sformatf("%s: %0d cancels to the memory port, expected %0d", name, cx_drops - drops0,
                   drops));
endtask

// Walk one request with a cancel armed, and check that it returns cancelled
task automatic cx_single(string name, ctx_t c, bit [35:0] va, int acc, cx_kind_t kind,
                         int phase, int drops, int expect_err = 0);
  int ras0 = ras_count;
  int fills0 = s1wc_fill_count + s2wc_fill_count + ntlb_fill_count;
  int drops0 = cx_drops;
  int results0 = cx_results;
  int s;
  int m;
  $display("cancel_phases: %s", name);
  issue(c, va, acc, 0, 0, expect_err);
  s = issue_slice;
  m = issue_mshr;
  cx_arm(kind, 1, phase);
  drain(20000);
  cx_expect(name, s, m, ras0, fills0, drops0, drops);
  if (cx_results != results0 + 1) fail($sformatf("%s: no cancelled result", name));
endtask

// A cancel in every phase of a walk
task automatic t_cancel_phases();
  bit [35:0] va;
  bit [35:0] tbl;
  bit [47:0] a;
  int beats0;
  int rsps0;

  use_nested();

  // Lookups
  cx_single("stage-1 walk-cache wait", hctx, map_host(0, HL_RWXU), 1, CX_PHASE, WphS1Wait, 0);
  cx_single("stage-2 lookup wait", nctx, map_nested(0, 0, GL_ALL, HL_S2), 1, CX_PHASE, WphS2Wait,
            0);

  // Reads
  cx_single("read request granted in the cancel cycle", nctx, map_nested(0, 0, GL_ALL, HL_S2), 1,
            CX_PHASE, WphRdReq, 0);
  rd_block = 1;
  cx_single("read held on rd_valid", nctx, map_nested(0, 0, GL_ALL, HL_S2), 1, CX_RD_HELD, 0, 0);
  if (rd_valid) fail("held read not withdrawn");
  rd_block = 0;
  beats0 = r_beats;
  rsps0 = rd_rsp_seen;
  cx_single("read outstanding", nctx, map_nested(0, 0, GL_ALL, HL_S2), 1, CX_RD_OUT, 0, 1);
  repeat (u_mem.max_latency + 40) @(posedge clk);
  if (r_beats - beats0 != rd_rsp_seen - rsps0 + 1)
    fail($sformatf("%0d read beats, %0d reached the walker, expected one dropped",
                   r_beats - beats0, rd_rsp_seen - rsps0));

  // Step engine
  cx_single("step wait", hctx, map_host(0, HL_RWXU), 1, CX_PHASE, WphStep, 0);
  cx_single("step", nctx, map_nested(0, 0, GL_ALL, HL_S2), 1, CX_PHASE, WphStepping, 0);

  // Updates, with the guest leaf's A clear
  ad_block = 1;
  va = new_va(0);
  void'(map_nested_at(nctx, va, 0, 0, GL_ALL & ~64'h20, HL_S2));
  tbl = gtable_of(nctx.s1root, va, 3);
  a = {ipa_to_pa(tbl), idx(va, 3), 3'b000};
  cx_single("update held on ad_valid", nctx, va, 1, CX_AD_HELD, 0, 0);
  if (ad_valid) fail("held update not withdrawn");
  ad_block = 0;
  repeat (200) @(posedge clk);
  if (mrd(a) & 64'h20) fail("A set by an update that was never handed over");
  cx_single("update outstanding, write not queued", nctx, va, 1, CX_AD_READ, 0, 1);
  repeat (200) @(posedge clk);
  if (mrd(a) & 64'h20) fail("A set by a pair whose write was not queued");
  cx_single("update outstanding, write queued", nctx, va, 1, CX_AD_WRITE, 0, 1);
  repeat (200) @(posedge clk);
  if (!(mrd(a) & 64'h20)) fail("A not set by a pair whose write was queued");
  issue(nctx, va, 1, 0);
  drain();

  // Result waiting behind a stale restart
  va = map_host(0, HL_RWXU);
  fork
    cx_single("result waiting, restart pending", hctx, va, 1, CX_DONE_STALE, 0, 0);
    begin
      bit [INVD_W-1:0] q[$];
      int c = -1;
      while (c < 0) begin
        @(posedge clk);
        c = cx_ctx(issue_slice, issue_mshr);
      end
      while (int'(u_walk.u_ctl.w_phase[c]) != WphAdReq) @(posedge clk);
      q.push_back(inv_desc(INV_HOST_VA, va, hctx.tagid, 0));
      broadcast(q);
    end
  join

  // A translation, a fault and an error after the cancels
  $display("cancel_phases: later walks");
  issue(nctx, map_nested(0, 0, GL_ALL, HL_S2), 1, 0);
  issue(hctx, map_host(1, HL_RWXU), 2, 0);
  drain();
  if (cx_pulses != cx_results)
    fail($sformatf("%0d cancel_count pulses for %0d cancelled results", cx_pulses, cx_results));
  $display("cancel_phases: %0d cancelled results, %0d cancel_count pulses, %0d late hand-overs",
           cx_results, cx_pulses, cx_late);
endtask

// Cancels that meet the result, and a cancel in the fill phase
task automatic t_cancel_cross();
  string names[4] = '{"done cycle", "result cycle", "cycle after the result", "fill phase"};
  use_nested();
  for (int k = 0; k < 4; k++) begin
    for (int host = 0; host < 2; host++) begin
      int ok0 = ok_count;
      int s1f0 = s1wc_fill_count;
      int ntf0 = ntlb_fill_count;
      int ras0 = ras_count;
      $display("cancel_cross: %s, %s walk", names[k], host ? "host" : "nested");
      if (host) issue(hctx, map_host(0, HL_RWXU), 1, 0, 0);
      else issue(nctx, map_nested(0, 0, GL_ALL, HL_S2), 1, 0, 0);
      case (k)
        0: cx_arm(CX_PHASE, 0, WphDone);
        1: cx_arm(CX_RESULT, 0);
        2: cx_arm(CX_AFTER, 0);
        default: cx_arm(CX_PHASE, 0, WphFill);
      endcase
      drain();
      if (ok_count != ok0 + 1) fail($sformatf("cancel_cross %s: no translation", names[k]));
      if (s1wc_fill_count == s1f0) fail($sformatf("cancel_cross %s: no S1WC fill", names[k]));
      if (!host && ntlb_fill_count == ntf0)
        fail($sformatf("cancel_cross %s: no NTLB fill", names[k]));
      if (ras_count != ras0) fail($sformatf("cancel_cross %s: error event", names[k]));
    end
  end
  if (cx_results != 0) fail("a crossing cancel returned a cancelled result");
  if (cx_pulses != 0) fail("cancel_count pulsed for a crossing cancel");
endtask

// A cancel in the cycle in which the walk expires
task automatic t_cancel_timeout();
  bit [35:0] va;
  bit [35:0] tbl;
  bit [47:0] a;
  int ras0;
  use_nested();
  csr_walk_timeout = 200;
  va = new_fault_va(0);
  void'(map_nested_at(nctx, va, 0, 0, GL_ALL, HL_S2));
  tbl = gtable_of(nctx.s1root, va, 1);
  a = {ipa_to_pa(tbl), idx(va, 1), 3'b000};
  store.stall[a[47:3]] = 3000;
  ras0 = ras_count;
  cx_single("cancel in the expiry cycle", nctx, va, 1, CX_EXPIRED, WphRdWait, 1, 9);
  if (ras_count != ras0) fail("timeout event from a cancelled walk");
  repeat (3200) @(posedge clk);

  $display("cancel_timeout: walk expired between two accesses, then cancelled");
  csr_walk_timeout = 2;
  ras0 = ras_count;
  cx_single("cancel after the expiry", nctx, va, 1, CX_EXPIRED, WphS1Wait, 0, 9);
  if (ras_count != ras0) fail("timeout event from a cancelled walk");
  store.stall.delete();
  csr_walk_timeout = 20'd65536;
  issue(nctx, va, 1, 0);
  drain();
endtask

// Every context cancelled in the same cycle
task automatic t_cancel_all();
  localparam int Trials = 40;
  localparam int Bound = 13;
  int delays[$] = '{0, 1, 2, 3, 4, 5, 6, 8, 10, 15, 20, 25, 30, 40, 50, 60, 70, 80, 100, 150};
  int cancelled = 0;
  int crossed = 0;
  use_nested();
  cx_lat_max = 0;
  for (int t = 0; t < Trials; t++) begin
    int wait_cycles = (t < delays.size()) ? delays[t] : $urandom_range(0, 400);
    int results0 = cx_results;
    int ok0 = ok_count + fault_count + error_count;
    int armed[$];
    if (t == Trials - 2) u_mem.ar_hold = 1;
    if (t == Trials - 1) u_mem.ar_hold = 0;
    for (int k = 0; k < NUM_WALKERS; k++) begin
      if (k % 3 == 2) issue(hctx, map_host(k % 2, HL_RWXU), $urandom_range(0, 2), 0, k % NUM_SLICES);
      else issue(nctx, map_nested(0, k % 2, GL_ALL & ~64'h20, HL_S2), $urandom_range(0, 2), 0,
                 k % NUM_SLICES);
      armed.push_back(issue_slice * NMSHR + issue_mshr);
    end

    // Wait until every context holds one of the walks
    while (slice_q[0].size() + slice_q[NUM_SLICES-1].size() != 0 || cx_busy_contexts() != NUM_WALKERS)
      @(posedge clk);
    repeat (wait_cycles) @(posedge clk);
    foreach (armed[i]) begin
      if (pend_v[armed[i]/NMSHR][armed[i]%NMSHR]) begin
        cx_kind[armed[i]/NMSHR][armed[i]%NMSHR] = CX_NOW;
        cx_want[armed[i]/NMSHR][armed[i]%NMSHR] = -1;
      end
    end
    drain(20000);
    if (t == Trials - 2) begin
      repeat (100) @(posedge clk);
      u_mem.ar_hold = 0;
      repeat (u_mem.max_latency + 40) @(posedge clk);
    end
    cancelled += cx_results - results0;
    crossed += NUM_WALKERS - (cx_results - results0);
    if (ok_count + fault_count + error_count - ok0 != NUM_WALKERS - (cx_results - results0))
      fail("a walk returned neither its result nor cancelled");
  end
  $display("cancel_all: %0d trials, %0d walks cancelled, %0d finished first", Trials, cancelled,
           crossed);
  $display("PERF walk_cancel_stop_cycles %0d target %0d (rise of wcancel to the last result, %0d contexts)",
           cx_lat_max, Bound, NUM_WALKERS);
  $display("PERF walk_cancel_late_handovers %0d target 0", cx_late);
  if (cx_lat_max > Bound) fail($sformatf("a cancelled result took %0d cycles", cx_lat_max));
  if (cancelled == 0) fail("no walk was cancelled");
  if (cx_pulses != cx_results) fail("cancel_count pulses differ from the cancelled results");
endtask

function automatic int cx_busy_contexts();
  int n = 0;
  for (int c = 0; c < NUM_WALKERS; c++) n += (u_walk.u_ctl.w_phase[c] != WphIdle);
  return n;
endfunction

// An orphaned read whose late beat must not reach the next walk of its context
task automatic t_cancel_orphan();
  bit [35:0] va;
  bit [35:0] va2;
  int beats0;
  int rsps0;
  int ok0;
  use_nested();

  $display("cancel_orphan: rd_ready held low");
  rd_block = 1;
  cx_single("read held, never handed over", nctx, map_nested(0, 0, GL_ALL, HL_S2), 1, CX_RD_HELD,
            0, 0);
  repeat (20) @(posedge clk);
  rd_block = 0;
  issue(nctx, map_nested(0, 0, GL_ALL, HL_S2), 1, 0, 0);
  drain();

  $display("cancel_orphan: ARREADY held low, read holds an AXI ID");
  va = map_nested(0, 0, GL_ALL, HL_S2);
  va2 = map_nested(0, 0, GL_ALL, HL_S2);
  u_mem.ar_hold = 1;
  beats0 = r_beats;
  rsps0 = rd_rsp_seen;
  cx_single("orphaned read", nctx, va, 1, CX_RD_OUT, 0, 1);
  if ($countones(u_axi.axi_id_busy) == 0) fail("no AXI ID reserved by the orphaned read");
  ok0 = ok_count;
  issue(nctx, va2, 1, 0, 0);
  repeat (50) @(posedge clk);
  u_mem.ar_hold = 0;
  drain();
  repeat (u_mem.max_latency + 40) @(posedge clk);
  if (ok_count != ok0 + 1) fail("the next walk did not translate");
  if (r_beats - beats0 != rd_rsp_seen - rsps0 + 1)
    fail($sformatf("%0d read beats, %0d reached the walker, expected one dropped",
                   r_beats - beats0, rd_rsp_seen - rsps0));
  if (u_axi.axi_id_busy != 0) fail("AXI IDs still reserved");
  if (cx_pulses != cx_results) fail("cancel_count pulses differ from the cancelled results");
endtask
