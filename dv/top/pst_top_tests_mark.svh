// Answer-only mark tests

// Crossbar sends, broadcasts and input-queue stays, on one cycle count
static bit mk_on = 0;
static longint mk_cycle = 0;
static bit [15:0] mk_vmid = 0;
static bit mk_watch[bit [35:0]];
static longint mk_accept[bit [35:0]];
static longint mk_send[bit [35:0]];
static longint mk_s2_desc = -1;
static int mk_s2_pos = -1;
static int mk_s2_len = 0;
static int mk_s2_batch = -1;
static int mk_batch_pos = 0;
static int mk_batches = 0;
static longint mk_commit = -1;
static longint mk_inv_done = -1;
static int mk_inv_core = 1;
static longint mk_inv_done_tb = 0;

// Input-queue entries per slice, in order: the page, its arrival and the batches started before it
static bit [35:0] mk_inq_vpn[4][$];
static longint mk_inq_in[4][$];
static int mk_inq_batches[4][$];
static int mk_inq_errors = 0;
static int mk_hold_best = 0;
static bit [35:0] mk_hold_vpn = 0;
static bit mk_hold_s2 = 0;
static longint mk_hold_cycles = 0;

// Print every failed check of these tests. The testbench prints only the first 30.
static function automatic void mk_fail(string msg);
  fail(msg);
  if (errors > 30) $display("mark: FAIL: %s", msg);
endfunction

static function automatic int mk_slice_of(bit [35:0] vpn);
  int bits = (NUM_SLICES == 4) ? 2 : 1;
  int s = 0;
  for (int b = 0; b < 36; b += bits) s ^= int'((vpn >> b) & ((1 << bits) - 1));
  return s;
endfunction

static function automatic void mk_arm(bit [15:0] vmid);
  mk_vmid = vmid;
  mk_watch.delete();
  mk_accept.delete();
  mk_send.delete();
  mk_s2_desc = -1;
  mk_s2_pos = -1;
  mk_s2_len = 0;
  mk_s2_batch = -1;
  mk_commit = -1;
  mk_inv_done = -1;
  mk_hold_best = 0;
  mk_hold_vpn = 0;
  mk_hold_s2 = 0;
  mk_hold_cycles = 0;
endfunction

static task automatic mk_monitor();
  while (mk_on) begin
    @(posedge clk);
    mk_cycle++;

    // Record lookups of watched pages on core 0 and their first send
    for (int p = 0; p < 3; p++)
    if (lk_req_valid[p] && lk_req_ready[p]) begin
      bit [35:0] vpn = lk_req_va[p*VA_W+12+:PN_W];
      if (mk_watch.exists(vpn) && !mk_accept.exists(vpn)) mk_accept[vpn] = mk_cycle;
    end
    for (int t = 0; t < 2; t++)
    if (dut.l1_mreq_valid[t] && dut.xbar_mreq_ready[t]) begin
      bit [35:0] vpn = dut.l1_mreq[t*MREQ_W+MREQ_VPN_LSB+:PN_W];
      if (mk_watch.exists(vpn) && !mk_send.exists(vpn)) mk_send[vpn] = mk_cycle;
    end

    // Place the INV_S2_VMID in its batch
    if (dut.sdn_bc_valid) begin
      bit [INVD_W-1:0] d = dut.sdn_bc_desc;
      if (dut.sdn_bc_first) begin
        mk_batch_pos = 0;
        mk_batches++;
      end else mk_batch_pos++;
      if (d[INVD_TYPE_LSB+:INV_TYPE_W] == INV_S2_VMID && d[INVD_VMID_LSB+:VMID_W] == mk_vmid &&
          mk_s2_desc < 0) begin
        mk_s2_desc  = mk_cycle;
        mk_s2_pos   = mk_batch_pos;
        mk_s2_batch = mk_batches;
      end
      if (dut.sdn_bc_last && mk_s2_batch == mk_batches && mk_s2_len == 0)
        mk_s2_len = mk_batch_pos + 1;
    end

    // Follow each slice input queue by its transfers and credits. An entry may leave in
    // the cycle in which it arrives, so the arrival is queued first.
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (dut.xbar_sreq_valid[s]) begin
        mk_inq_vpn[s].push_back(dut.xbar_sreq[s*SREQ_W+MREQ_VPN_LSB+:PN_W]);
        mk_inq_in[s].push_back(mk_cycle);
        mk_inq_batches[s].push_back(mk_batches);
      end
      if (dut.slice_sreq_credit[s]) begin
        if (mk_inq_vpn[s].size() == 0) mk_inq_errors++;
        else begin
          bit [35:0] vpn = mk_inq_vpn[s].pop_front();
          longint in = mk_inq_in[s].pop_front();
          int started = mk_inq_batches[s].pop_front();
          int passed = mk_batches - started;
          bit s2 = mk_s2_batch > started && mk_s2_batch <= mk_batches;
          if (mk_watch.exists(vpn) && (passed > mk_hold_best || passed == mk_hold_best && s2)) begin
            mk_hold_best = passed;
            mk_hold_vpn = vpn;
            mk_hold_s2 = s2;
            mk_hold_cycles = mk_cycle - in;
          end
        end
      end
    end

    // Commit of core 0 and completion of the INV_S2_VMID
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == core_reg(0, CORE_COMMIT)
        && apb_pwdata[0])
      mk_commit = mk_cycle;
    if (inv_done[mk_inv_core] && mk_s2_desc >= 0 && mk_inv_done < 0) mk_inv_done = mk_cycle;
  end
endtask

static task automatic mk_start();
  mk_on = 1;
  for (int s = 0; s < 4; s++) begin
    mk_inq_vpn[s].delete();
    mk_inq_in[s].delete();
    mk_inq_batches[s].delete();
  end
  fork
    mk_monitor();
  join_none
  build.table_a = 1;
  build.table_af = 1;
  u_mem.ready_percent = 100;

  // Turn the scrub off, so that no scrub takes a slice slot in a timed window
  reg_write(REG_CTRL, 0);
endtask

// A root move: pages under R0, and R1 as a copy with every page moved
typedef struct {
  ctx_t old_ctx;
  ctx_t new_ctx;
  bit [47:0] va[$];
  bit [47:0] pa_old[$];
  bit [47:0] pa_new[$];
} mk_move_t;

// Pages hashing to one slice, each on its own IPA page and frame under each root
static function automatic void mk_build(ref mk_move_t mv, input bit [15:0] vmid, int pages,
                                        int slice, int area);
  gattr_t g = build.gattr(1, 1, 0, 0, 0, 0, 1, 1);
  hattr_t h = build.hattr(1, 1, 1, 1, 0, MT_WB, 1);
  bit [47:0] ipa_base = new_ipa_chunk();
  bit [47:0] pa_base = new_pa_chunk();
  bit [47:0] va = region(area) + 48'h0000_0020_0000;
  rsp_t e;
  mv.old_ctx = make_nested(vmid, 12'h0d);
  mv.va.delete();
  mv.pa_old.delete();
  mv.pa_new.delete();
  while (mv.va.size() < pages) begin
    int k = mv.va.size();
    va += 48'h1000;
    if (mk_slice_of(va[47:12]) != slice) continue;
    mv.va.push_back(va);
    mv.pa_old.push_back(pa_base + 48'(k) * 48'h2000);
    mv.pa_new.push_back(pa_base + 48'(k) * 48'h2000 + 48'h1000);
    map_va(mv.old_ctx, va, ipa_base + 48'(k) * 48'h1000, mv.pa_old[k], SIZE_4K, SIZE_4K, g, h);
  end
  mv.new_ctx = mv.old_ctx;
  mv.new_ctx.s2root = wc_copy_host(mv.old_ctx.s2root);
  foreach (mv.va[k]) wc_repoint_s2(mv.new_ctx.s2root, ipa_base + 48'(k) * 48'h1000, mv.pa_new[k]);

  // Check that the roots give the frames meant
  foreach (mv.va[k]) begin
    e = model.expect_now(mv.old_ctx, mv.va[k], ACC_LOAD, 0);
    if (e.status != STATUS_OK || e.pa[47:12] != mv.pa_old[k][47:12])
      mk_fail($sformatf("stimulus: R0 gives %s for va %h", rsp_str(e), mv.va[k]));
    e = model.expect_now(mv.new_ctx, mv.va[k], ACC_LOAD, 0);
    if (e.status != STATUS_OK || e.pa[47:12] != mv.pa_new[k][47:12])
      mk_fail($sformatf("stimulus: R1 gives %s for va %h", rsp_str(e), mv.va[k]));
  end
endfunction

// Check one lookup: R1's frame when it was accepted after inv_done, either frame before
static function automatic bit mk_check(int seq, string what, bit [47:0] va, bit [47:0] pa_old,
                                       bit [47:0] pa_new, bit after_done);
  rsp_t r;
  bit [47:0] off = va & 48'hFFF;
  if (!seq_rsp.exists(seq)) begin
    mk_fail($sformatf("%s, va %h: no response", what, va));
    return 0;
  end
  r = seq_rsp[seq];
  if (r.status == STATUS_OK && r.pa == (pa_new | off)) return 1;
  if (!after_done && r.status == STATUS_OK && r.pa == (pa_old | off)) return 1;
  mk_fail($sformatf("%s, va %h: expected frame %h of R1%s, seen %s%s", what, va, pa_new[47:12],
                    after_done ? "" : $sformatf(" or %h of R0", pa_old[47:12]),
                    r.status == STATUS_OK ? $sformatf("frame %h", r.pa[47:12]) : rsp_str(r),
                    r.status == STATUS_OK && r.pa[47:12] == pa_old[47:12] ?
                        " (the frame of R0)" : ""));
  return 0;
endfunction

// One round of lookups of every page on ports first_port to last_port, all
// accepted after inv_done, so each must return the frame of R1
static task automatic mk_after(ref mk_move_t mv, input string what, input int first_port,
                               input int last_port, input int round, output int wrong);
  int seqs[$];
  string whats[$];
  bit [47:0] vas[$];
  int idx[$];
  wrong = 0;
  @(negedge clk);
  for (int p = first_port; p <= last_port; p++)
  foreach (mv.va[k]) begin
    vas.push_back(mv.va[k] + 48'(16 * p + 256 * round + 8));
    idx.push_back(k);
    seqs.push_back(issue(p, vas[vas.size()-1], 0, 0));
    whats.push_back($sformatf("%s on port %0d", what, p));
  end
  foreach (seqs[i]) wait_seq(seqs[i]);
  foreach (seqs[i]) begin
    if (!seq_accept.exists(seqs[i]) || seq_accept[seqs[i]] <= mk_inv_done_tb)
      mk_fail($sformatf("stimulus: %s accepted before the cycle after inv_done", whats[i]));
    if (!mk_check(seqs[i], whats[i], vas[i], mv.pa_old[idx[i]], mv.pa_new[idx[i]], 1)) wrong++;
  end
endtask

// Wait for a command and note the testbench cycle of its inv_done
static task automatic mk_wait_inv(int seq);
  wait_inv(seq);
  mk_inv_done_tb = cycle;
endtask

// INV_S2_VMID as the second descriptor of a batch, swept over the send cycles of misses under R0
static task automatic test_mark_batch_second();
  localparam int Pages = 12;
  int first_lead, last_lead;
  int hist[int];
  int wrong_total = 0;
  int r0_total = 0;
  int trials = 0;
  int bad_trials[$];
  if (NUM_CORES < 2) begin
    mk_fail("batch_second needs two cores");
    return;
  end
  if (!$value$plusargs("first_lead=%d", first_lead)) first_lead = -8;
  if (!$value$plusargs("last_lead=%d", last_lead)) last_lead = 1;
  mk_inv_core = 1;
  mk_start();
  u_mem.fixed_latency = 40;

  for (int lead = first_lead; lead <= last_lead; lead++) begin
    mk_move_t mv;
    bit [15:0] vmid = 16'(16'h500 + trials);
    int r0_seq[$];
    int r0_idx[$];
    int other_seq, s2_seq;
    int wrong = 0;
    int r0 = 0;
    string sends = "";
    trials++;
    mk_build(mv, vmid, Pages, 0, 60 + trials);

    // Both cores run R0, core 1 moves to R1 ahead, core 0 holds R1 in its shadow registers
    set_ctx(0, mv.old_ctx);
    set_ctx(1, mv.new_ctx);
    reg_write(core_reg(0, CORE_S2ROOT_LO), {mv.new_ctx.s2root[19:0], 12'd0});
    reg_write(core_reg(0, CORE_S2ROOT_HI), {16'd0, mv.new_ctx.s2root[35:20]});
    wait_idle();
    repeat (8) @(posedge clk);
    mk_arm(vmid);
    foreach (mv.va[k]) mk_watch[mv.va[k][47:12]] = 1;

    // Misses under R0 on the three ports of core 0, the commit of R1, then the batch:
    // an unrelated INV_GUEST_VA from core 0 and the INV_S2_VMID from core 1
    @(negedge clk);
    fork
      begin
        if (lead > 0) repeat (lead) @(negedge clk);
        foreach (mv.va[k]) begin
          r0_seq.push_back(issue(k % 3, mv.va[k] + 48'h10, 0, 0));
          r0_idx.push_back(k);
        end
      end
      begin
        if (lead < 0) repeat (-lead) @(negedge clk);
        reg_write(core_reg(0, CORE_COMMIT), 1);
        other_seq = invalidate_nb(0, INV_GUEST_VA, 48'h0000_7777_7000, 12'h0d, vmid ^ 16'h4000);
        s2_seq = invalidate_nb(1, INV_S2_VMID, 0, 0, vmid);
      end
    join
    mk_wait_inv(s2_seq);
    wait_inv(other_seq);

    // Lookups after inv_done, while the misses under R0 may still be outstanding, and again once idle
    mk_after(mv, $sformatf("lead %0d: lookup right after inv_done", lead), 0, 5, 0, wrong);
    foreach (r0_seq[i]) wait_seq(r0_seq[i]);
    wait_idle();
    repeat (8) @(posedge clk);
    begin
      int late;
      mk_after(mv, $sformatf("lead %0d: lookup once idle", lead), 0, 5, 1, late);
      wrong += late;
    end

    // The lookups accepted up to the commit used R0; every one may end with either frame
    foreach (r0_seq[i]) begin
      bit [35:0] vpn = mv.va[r0_idx[i]][47:12];
      if (!mk_check(r0_seq[i], $sformatf("lead %0d: lookup under R0", lead), mv.va[r0_idx[i]] + 48'h10,
                    mv.pa_old[r0_idx[i]], mv.pa_new[r0_idx[i]], 0))
        wrong++;
      if (mk_accept.exists(vpn) && mk_accept[vpn] <= mk_commit && mk_send.exists(vpn)) begin
        int d = int'(mk_send[vpn] - mk_s2_desc);
        r0++;
        if (hist.exists(d)) hist[d]++;
        else hist[d] = 1;
        sends = {sends, $sformatf(" %0d", d)};
      end
    end

    // The INV_S2_VMID must be the second descriptor of a batch of two
    if (mk_s2_pos != 1 || mk_s2_len != 2)
      mk_fail($sformatf("stimulus: lead %0d: INV_S2_VMID at position %0d of a batch of %0d", lead,
                        mk_s2_pos, mk_s2_len));
    if (mk_commit < 0 || mk_s2_desc <= mk_commit)
      mk_fail($sformatf("stimulus: lead %0d: the commit did not precede the command", lead));
    $display("mark: batch_second lead %0d: commit at %0d, INV_S2_VMID descriptor %0d cycles after it, inv_done %0d after it; %0d misses under R0, sent at (cycles from the descriptor)%s; %0d wrong answers",
             lead, mk_commit, mk_s2_desc - mk_commit, mk_inv_done - mk_commit, r0, sends, wrong);
    r0_total += r0;
    wrong_total += wrong;
    if (wrong > 0) bad_trials.push_back(lead);
  end
  mk_on = 0;
  u_mem.fixed_latency = 0;
  u_mem.ready_percent = 70;

  // The sends must have met the first descriptor, the second, and the cycle after the batch
  begin
    string text = "";
    foreach (hist[d]) text = {text, $sformatf(" %0d:%0d", d, hist[d])};
    $display("mark: batch_second: %0d trials, %0d misses under R0 by send cycle from the INV_S2_VMID descriptor (cycle:count)%s",
             trials, r0_total, text);
  end
  for (int d = -1; d <= 1; d++)
  if (!hist.exists(d))
    mk_fail($sformatf("stimulus: no miss under R0 was sent %0d cycles from the INV_S2_VMID descriptor", d));
  if (bad_trials.size() > 0) begin
    string text = "";
    foreach (bad_trials[i]) text = {text, $sformatf(" %0d", bad_trials[i])};
    $display("mark: batch_second: %0d wrong answers, in the trials with lead%s", wrong_total, text);
  end
endtask

// Misses under R0 held in a full slice input queue while eight batches pass, one of them the INV_S2_VMID
static task automatic test_mark_inq_hold();
  localparam int Pages = 6;
  localparam int Blockers = 16;
  int positions[$] = '{0, 4, 7};
  int wrong_total = 0;
  int reached = 0;
  int trial = 0;
  if (NUM_CORES < 2) begin
    mk_fail("inq_hold needs two cores");
    return;
  end
  mk_inv_core = 1;
  mk_start();

  foreach (positions[t]) begin
    mk_move_t mv;
    ctx_t host;
    bit [47:0] blockers[$];
    bit [15:0] vmid = 16'(16'h600 + t);
    int r0_seq[$];
    int r0_idx[$];
    int block_seq[$];
    int inv_seqs[$];
    int wrong = 0;
    int late;
    hattr_t h = build.hattr(1, 1, 1, 1, 0, MT_WB, 1);
    bit [47:0] pa_base = new_pa_chunk();
    bit [47:0] va = region(90 + t);
    trial++;
    mk_build(mv, vmid, Pages, 0, 80 + t);

    // Host pages of core 1 on the same slice, to fill its MSHRs and park queue
    host = make_host(12'(12'h40 + t));
    while (blockers.size() < Blockers) begin
      va += 48'h1000;
      if (mk_slice_of(va[47:12]) != 0) continue;
      build.host_map(host.hroot, va, pa_base + 48'(blockers.size()) * 48'h1000, SIZE_4K, h);
      blockers.push_back(va);
    end
    set_ctx(1, host);
    set_ctx(0, mv.old_ctx);
    reg_write(core_reg(0, CORE_S2ROOT_LO), {mv.new_ctx.s2root[19:0], 12'd0});
    reg_write(core_reg(0, CORE_S2ROOT_HI), {16'd0, mv.new_ctx.s2root[35:20]});
    wait_idle();
    repeat (8) @(posedge clk);
    mk_arm(vmid);
    foreach (mv.va[k]) mk_watch[mv.va[k][47:12]] = 1;

    // Block the slice with slow walks, then queue the misses under R0 behind them
    u_mem.fixed_latency = 300;
    @(negedge clk);
    foreach (blockers[k]) block_seq.push_back(issue(3 + k % 3, blockers[k] + 48'h20, 0, 0));
    repeat (80) @(negedge clk);
    foreach (mv.va[k]) begin
      r0_seq.push_back(issue(k % 3, mv.va[k] + 48'h10, 0, 0));
      r0_idx.push_back(k);
    end
    repeat (40) @(negedge clk);

    // Commit R1 on core 0, then eight batches of one command each
    reg_write(core_reg(0, CORE_COMMIT), 1);
    for (int b = 0; b < 8; b++) begin
      int seq;
      if (b == positions[t]) begin
        seq = invalidate_nb(1, INV_S2_VMID, 0, 0, vmid);
        mk_wait_inv(seq);
      end else begin
        seq = invalidate_nb(b % 2, INV_GUEST_VA, 48'h0000_7777_7000 + 48'(b) * 48'h1000, 12'h0d,
                            vmid ^ 16'h4000);
        wait_inv(seq);
      end
    end
    u_mem.fixed_latency = 40;

    // Lookups on core 0 after inv_done, while the misses under R0 may still wait
    mk_after(mv, $sformatf("trial %0d: lookup right after inv_done", trial), 0, 2, 0, wrong);
    foreach (r0_seq[i]) wait_seq(r0_seq[i]);
    foreach (block_seq[i]) wait_seq(block_seq[i]);
    wait_idle();
    repeat (8) @(posedge clk);

    // Every lookup under R0 may end with either frame; then both cores look up under R1
    foreach (r0_seq[i])
    if (!mk_check(r0_seq[i], $sformatf("trial %0d: lookup under R0", trial),
                  mv.va[r0_idx[i]] + 48'h10, mv.pa_old[r0_idx[i]], mv.pa_new[r0_idx[i]], 0))
      wrong++;
    set_ctx(1, mv.new_ctx);
    mk_after(mv, $sformatf("trial %0d: lookup once idle", trial), 0, 5, 1, late);
    wrong += late;
    wait_idle();

    if (mk_commit < 0 || mk_s2_desc <= mk_commit)
      mk_fail($sformatf("stimulus: trial %0d: the commit did not precede the command", trial));
    if (mk_hold_best >= 8 && mk_hold_s2) reached++;
    else
      mk_fail($sformatf("stimulus: trial %0d: the longest stay of a miss under R0 in an input queue spanned %0d batch starts%s, not eight with the INV_S2_VMID",
                        trial, mk_hold_best, mk_hold_s2 ? " with the INV_S2_VMID" : ""));
    $display("mark: inq_hold trial %0d: INV_S2_VMID in batch %0d of 8; page %h stayed %0d cycles in its input queue across %0d batch starts%s; %0d wrong answers",
             trial, positions[t] + 1, mk_hold_vpn, mk_hold_cycles, mk_hold_best,
             mk_hold_s2 ? " including the INV_S2_VMID" : "", wrong);
    wrong_total += wrong;
  end
  mk_on = 0;
  u_mem.fixed_latency = 0;
  u_mem.ready_percent = 70;
  if (mk_inq_errors > 0)
    mk_fail($sformatf("stimulus: %0d input-queue credits with no transfer recorded", mk_inq_errors));
  $display("mark: inq_hold: %0d trials, %0d reached eight batches over a held miss under R0, %0d wrong answers",
           trial, reached, wrong_total);
endtask

static task automatic run_mark_test(string name, output bit found);
  found = 1;
  case (name)
    "mark_batch_second": test_mark_batch_second();
    "mark_inq_hold": test_mark_inq_hold();
    default: found = 0;
  endcase
endtask
