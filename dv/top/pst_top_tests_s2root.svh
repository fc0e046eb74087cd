// Stage-2 root moves and VMID reuse

typedef struct {
  int        seq;
  bit [47:0] va;
  rsp_t      old_rsp;
  rsp_t      new_rsp;
  string     what;
  ctx_t      ctx;
  bit        exact;
} s2r_look_t;

static bit s2r_on = 0;
static longint s2r_cycle = 0;
static bit s2r_armed = 0;
static int s2r_port = 1;
static int s2r_inv_core = 1;
static bit s2r_want_first = 0;
static bit [3:0] s2r_id = 0;
static bit [47:0] s2r_start_word = 0;
static bit s2r_old_page[bit [35:0]];
static longint s2r_accept = 0;
static longint s2r_answer = 0;
static longint s2r_first_read = 0;
static int s2r_reads = 0;
static int s2r_starts_before = 0;
static int s2r_starts_after = 0;
static longint s2r_last_old_read = 0;
static int s2r_old_before_cmd = 0;
static int s2r_old_after_cmd = 0;
static int s2r_old_after_done = 0;
static int s2r_old_unowned = 0;
static longint s2r_first_unowned = 0;
static longint s2r_commit_first = 0;
static longint s2r_commit_last = 0;
static longint s2r_commit_at[NUM_CORES];
static longint s2r_inv_valid = 0;
static longint s2r_inv_accept = 0;
static longint s2r_inv_done = 0;
static bit s2r_busy[NUM_PORTS][16];
static longint s2r_busy_accept[NUM_PORTS][16];
static bit s2r_at_cmd[NUM_PORTS][16];
static int s2r_at_cmd_count = 0;
static int s2r_at_cmd_total = 0;
static longint s2r_last_cmd_answer = 0;
static s2r_look_t s2r_looks[$];

// Follow lookups, reads of the retired tables, commits and the command on one count
static task automatic s2r_monitor();
  while (s2r_on) begin
    @(posedge clk);
    s2r_cycle++;

    // Reads, counted before the answers of the same cycle
    if (s2r_armed && m_axi_arvalid && m_axi_arready) begin
      if (s2r_accept != 0 && s2r_answer == 0) s2r_reads++;
      if (s2r_accept != 0 && s2r_first_read == 0) s2r_first_read = s2r_cycle;
      if (s2r_start_word != 0 && m_axi_araddr == s2r_start_word) begin
        if (s2r_inv_accept == 0) s2r_starts_before++;
        else s2r_starts_after++;
      end
      if (s2r_old_page.exists(m_axi_araddr[47:12])) begin
        s2r_last_old_read = s2r_cycle;
        if (s2r_inv_accept == 0) s2r_old_before_cmd++;
        else s2r_old_after_cmd++;
        if (s2r_inv_done != 0) begin
          s2r_old_after_done++;
          if (s2r_at_cmd_count == 0) begin
            s2r_old_unowned++;
            if (s2r_first_unowned == 0) s2r_first_unowned = s2r_cycle;
          end
        end
      end
    end

    // Answers
    for (int p = 0; p < NUM_PORTS; p++)
    if (lk_rsp_valid[p]) begin
      int id = lk_rsp_id[p*LK_ID_W+:LK_ID_W];
      if (s2r_armed && p == s2r_port && s2r_accept != 0 && s2r_answer == 0 && id == s2r_id)
        s2r_answer = s2r_cycle;
      if (s2r_at_cmd[p][id]) begin
        s2r_at_cmd[p][id] = 0;
        s2r_at_cmd_count--;
        s2r_last_cmd_answer = s2r_cycle;
      end
      s2r_busy[p][id] = 0;
    end

    // Acceptances
    for (int p = 0; p < NUM_PORTS; p++)
    if (lk_req_valid[p] && lk_req_ready[p]) begin
      int id = lk_req_id[p*LK_ID_W+:LK_ID_W];
      if (s2r_armed && s2r_want_first && p == s2r_port && s2r_accept == 0) begin
        s2r_accept = s2r_cycle;
        s2r_id = 4'(id);
      end
      s2r_busy[p][id] = 1;
      s2r_busy_accept[p][id] = s2r_cycle;
    end

    // Commits of the new context
    if (s2r_armed && apb_psel && apb_penable && apb_pready && apb_pwrite)
      for (int c = 0; c < NUM_CORES; c++)
      if (apb_paddr == core_reg(c, CORE_COMMIT) && apb_pwdata[0]) begin
        if (s2r_commit_first == 0) s2r_commit_first = s2r_cycle;
        s2r_commit_last = s2r_cycle;
        s2r_commit_at[c] = s2r_cycle;
      end

    // The command, and the lookups of the old context outstanding at it
    if (s2r_armed && inv_req_valid[s2r_inv_core] && s2r_inv_valid == 0) s2r_inv_valid = s2r_cycle;
    if (s2r_armed && inv_req_valid[s2r_inv_core] && inv_req_ready[s2r_inv_core] &&
        s2r_inv_accept == 0) begin
      s2r_inv_accept = s2r_cycle;
      for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < 16; i++)
      if (s2r_busy[p][i] &&
          (s2r_commit_at[p/3] == 0 || s2r_busy_accept[p][i] <= s2r_commit_at[p/3])) begin
        s2r_at_cmd[p][i] = 1;
        s2r_at_cmd_count++;
        s2r_at_cmd_total++;
      end
    end
    if (s2r_armed && inv_done[s2r_inv_core] && s2r_inv_accept != 0 && s2r_inv_done == 0)
      s2r_inv_done = s2r_cycle;
  end
endtask

// Start a trial. The retired tables are added with s2r_retire.
static function automatic void s2r_arm(bit [47:0] start_word, bit want_first);
  s2r_armed = 1;
  s2r_want_first = want_first;
  s2r_start_word = start_word;
  s2r_old_page.delete();
  s2r_accept = 0;
  s2r_answer = 0;
  s2r_first_read = 0;
  s2r_reads = 0;
  s2r_starts_before = 0;
  s2r_starts_after = 0;
  s2r_last_old_read = 0;
  s2r_old_before_cmd = 0;
  s2r_old_after_cmd = 0;
  s2r_old_after_done = 0;
  s2r_old_unowned = 0;
  s2r_first_unowned = 0;
  s2r_commit_first = 0;
  s2r_commit_last = 0;
  for (int c = 0; c < NUM_CORES; c++) s2r_commit_at[c] = 0;
  s2r_inv_valid = 0;
  s2r_inv_accept = 0;
  s2r_inv_done = 0;
  for (int p = 0; p < NUM_PORTS; p++) for (int i = 0; i < 16; i++) s2r_at_cmd[p][i] = 0;
  s2r_at_cmd_count = 0;
  s2r_at_cmd_total = 0;
  s2r_last_cmd_answer = 0;
  s2r_looks.delete();
endfunction

// Add every page of a table tree to the retired pages
static function automatic void s2r_retire(bit [35:0] root, bit guest);
  bit [35:0] pages[$];
  int levels[$];
  pages.push_back(root);
  levels.push_back(0);
  while (pages.size() > 0) begin
    bit [35:0] page = pages.pop_front();
    int lv = levels.pop_front();
    s2r_old_page[page] = 1;
    if (lv == 3) continue;
    for (int w = 0; w < 512; w++) begin
      bit [63:0] v = mem.peek({page, 12'h000} + 48'(w * 8));
      bit next = guest ? (v[GD_P] && !v[GD_PS]) : (v[HD_VALID] && v[HD_TABLE]);
      if (next) begin
        pages.push_back(v[47:12]);
        levels.push_back(lv + 1);
      end
    end
  end
endfunction

// Print every failed check of these tests. The testbench prints only the first 30.
static function automatic void s2r_fail(string msg);
  fail(msg);
  if (errors > 30) $display("s2_root: FAIL: %s", msg);
endfunction

// Issue a lookup with the answers of the old and the new context
static function automatic int s2r_issue(int port, bit [47:0] va, bit write, ctx_t old_ctx,
                                        ctx_t new_ctx, string what, int gap = 0);
  s2r_look_t l;
  bit [1:0] acc = (port % 3 == 0) ? ACC_FETCH : (write ? ACC_STORE : ACC_LOAD);
  l.seq = issue(port, va, write, 0, gap);
  l.va = va;
  l.old_rsp = model.expect_now(old_ctx, va, acc, 0);
  l.new_rsp = model.expect_now(new_ctx, va, acc, 0);
  l.what = what;
  s2r_looks.push_back(l);
  return l.seq;
endfunction

static task automatic s2r_wait_looks();
  foreach (s2r_looks[k]) wait_seq(s2r_looks[k].seq);
endtask

// Cycle of the last inv_done of a command, on the count of the lookup records
static function automatic longint s2r_done_cycle(int core, int inv_seq);
  return inv_raise[core] + longint'(inv_latency[inv_seq]);
endfunction

// A lookup accepted after inv_done must give the new context's answer. One
// accepted earlier may give either, and with the old root cleared also a
// stage-2 fault of its own VA, because its stage-2 steps may use either root.
static function automatic int s2r_check_looks(longint done_cycle, bit fault_ok, string where,
                                              output int after);
  int wrong = 0;
  after = 0;
  foreach (s2r_looks[k]) begin
    s2r_look_t l = s2r_looks[k];
    rsp_t r;
    bit late;
    if (!seq_rsp.exists(l.seq) || !seq_accept.exists(l.seq)) begin
      s2r_fail($sformatf("%s: %s, va %h: no response", where, l.what, l.va));
      wrong++;
      continue;
    end
    r = seq_rsp[l.seq];
    late = seq_accept[l.seq] > done_cycle;
    if (late) after++;
    if (model.same_result(l.new_rsp, r)) continue;
    if (!late && model.same_result(l.old_rsp, r)) continue;
    if (!late && fault_ok && r.status == STATUS_FAULT && r.fstage && r.gva == l.va) continue;
    wrong++;
    s2r_fail($sformatf(
             "%s: %s, va %h accepted %0d cycles %s inv_done: seen %s, expected %s%s%s", where,
             l.what, l.va, late ? seq_accept[l.seq] - done_cycle : done_cycle - seq_accept[l.seq],
             late ? "after" : "up to", rsp_str(r), rsp_str(l.new_rsp),
             late ? "" : {" or ", rsp_str(l.old_rsp)},
             model.same_result(l.old_rsp, r) ? " (the old context's answer)" : ""));
  end
  return wrong;
endfunction

// Old tables are read after inv_done only while a lookup of the old context
// outstanding at the command is unanswered
static function automatic void s2r_check_reads(string where);
  if (s2r_old_unowned > 0)
    s2r_fail($sformatf(
             "%s: %0d reads of the retired tables after inv_done with no lookup of the command outstanding, the first %0d cycles after inv_done (last such lookup answered %0d cycles after it)",
             where, s2r_old_unowned, s2r_first_unowned - s2r_inv_done,
             s2r_last_cmd_answer - s2r_inv_done));
endfunction

// Commit the shadow context on both cores and move with INV_S2_VMID
static task automatic s2r_commit_and_flush(int c1, bit [15:0] vmid, bit clear_root,
                                           bit [35:0] old_root, output longint done_cycle);
  int inv_seq;
  bit log_edits = mem.log_edits;
  for (int c = 0; c <= c1; c++) reg_write(core_reg(c, CORE_COMMIT), 1);

  // Log the clear, so that the model still allows what the old root gave before it
  if (clear_root) begin
    mem.log_edits = 1;
    for (int w = 0; w < 512; w++)
    if (mem.peek({old_root, 12'h000} + 48'(w * 8)) != 0)
      build.set_word({old_root, 12'h000} + 48'(w * 8), 64'd0, FMT_HOST);
    mem.log_edits = log_edits;
  end
  inv_seq = invalidate_nb(s2r_inv_core, INV_S2_VMID, 0, 0, vmid);
  wait_inv(inv_seq);
  done_cycle = s2r_done_cycle(s2r_inv_core, inv_seq);
endtask

static task automatic s2r_start_monitor();
  if (s2r_on) return;
  s2r_on = 1;
  fork
    s2r_monitor();
  join_none
endtask

// Results of the root-move sweep
static int s2r_trials = 0;
static bit s2r_clear = 0;
static bit s2r_quiesced = 0;
static int s2r_before_read = 0;
static int s2r_restarted = 0;
static int s2r_unrestarted = 0;
static int s2r_after_answer = 0;
static int s2r_old_after = 0;
static int s2r_wrong_lookups = 0;
static int s2r_late_lookups = 0;
static int s2r_first_other = 0;
static int s2r_first_fault = 0;
static string s2r_bad_points[$];
static int s2r_stimulus_errors = 0;
static bit s2r_traffic_on = 0;

// Keep the traffic ports looking up the traffic pages until the commit
static task automatic s2r_traffic(bit [47:0] pages[$], int ports[$], ctx_t old_ctx,
                                  ctx_t new_ctx, int trial);
  int k = 0;
  while (s2r_traffic_on) begin
    foreach (ports[i])
    if (lk_q[ports[i]].size() == 0 && s2r_traffic_on)
      void'(s2r_issue(ports[i], pages[(k+i)%pages.size()] + 48'((8 * k) % 4096),
                      ports[i] % 3 == 2 && k % 3 == 1, old_ctx, new_ctx,
                      $sformatf("trial %0d traffic on port %0d", trial, ports[i])));
    k++;
    repeat (6) @(negedge clk);
  end
endtask

// One trial: a cold nested walk of X under the old root R0 with walks of the
// traffic pages beside it, and offset cycles after its acceptance the commit
// of the new root R1 on both cores and an INV_S2_VMID. R0 stays valid and maps
// every page to another frame than R1. Offset -1 moves nothing and times a
// lone walk.
static task automatic s2r_trial(int trial, int offset, bit early, bit [47:0] ipa_base,
                                bit [47:0] pa_base, output int answer);
  bit [15:0] vmid = 16'(16'h300 + trial);
  ctx_t n = make_nested(vmid, 12'h0c);
  ctx_t moved;
  bit [47:0] x = region(52) + 48'h0000_0045_6000;
  bit [47:0] y = x + 48'h1000;
  bit [47:0] pages[$];
  int traffic_ports[$];
  bit [47:0] trial_ipa = ipa_base + 48'(trial) * 48'h8000;
  bit [47:0] trial_pa = pa_base + 48'(trial) * 48'h10000;
  gattr_t g = build.gattr(1, 1, 0, 0, 0, 0, 1, 1);
  hattr_t h = build.hattr(1, 1, 1, 1, 0, MT_WB, 1);
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  int first;
  longint done_cycle;
  int wrong, after;
  bit traffic = !s2r_quiesced && offset >= 0;
  rsp_t r, exp;
  string kind;
  string where = $sformatf("trial %0d offset %0d%s", trial, offset, early ? "e" : "");

  // Build R0 with X, its alias Y on the same IPA page and the traffic pages,
  // then R1 as a copy with every one of those IPA pages on a new frame
  map_va(n, x, trial_ipa, trial_pa, SIZE_4K, SIZE_4K, g, h);
  build.guest_map(1, n.s2root, n.groot, y, trial_ipa, SIZE_4K, g);
  pages.push_back(x);
  for (int k = 0; k < 5; k++) begin
    bit [47:0] t = region(53) + (48'(k) << 21) + 48'(k) * 48'h3000;
    map_va(n, t, trial_ipa + 48'(k + 1) * 48'h1000, trial_pa + 48'(k + 1) * 48'h2000, SIZE_4K,
           SIZE_4K, g, h);
    pages.push_back(t);
  end
  moved = n;
  moved.s2root = wc_copy_host(n.s2root);
  for (int k = 0; k < 6; k++)
    wc_repoint_s2(moved.s2root, trial_ipa + 48'(k) * 48'h1000,
                  trial_pa + 48'(k) * 48'h2000 + 48'h1000);
  foreach (pages[k]) begin
    rsp_t e0 = model.expect_now(n, pages[k], ACC_LOAD, 0);
    rsp_t e1 = model.expect_now(moved, pages[k], ACC_LOAD, 0);
    if (e0.status != STATUS_OK || e1.status != STATUS_OK || e0.pa == e1.pa) begin
      s2r_fail($sformatf("%s: stimulus error, page %h gives %s under R0 and %s under R1", where,
                         pages[k], rsp_str(e0), rsp_str(e1)));
      s2r_stimulus_errors++;
    end
  end

  // Give both cores R0 and leave R1 in their shadow registers
  set_ctx(0, n);
  set_ctx(c1, n);
  for (int c = 0; c <= c1; c++) begin
    reg_write(core_reg(c, CORE_S2ROOT_LO), {moved.s2root[19:0], 12'd0});
    reg_write(core_reg(c, CORE_S2ROOT_HI), {16'd0, moved.s2root[35:20]});
  end
  wait_idle();
  repeat (8) @(posedge clk);

  // Look up X under R0, with the traffic pages on the other ports
  s2r_arm({n.s2root, 12'h000} + {build.index({n.groot, 12'h000}, 0), 3'b000}, 1);
  s2r_retire(n.s2root, 0);
  @(negedge clk);
  first = s2r_issue(s2r_port, x + 48'h18, 0, n, moved, "first lookup of X");
  if (traffic) begin
    for (int p = 0; p < 3 * (c1 + 1); p++) if (p != s2r_port) traffic_ports.push_back(p);
    foreach (traffic_ports[i])
      void'(s2r_issue(traffic_ports[i], pages[1+i%5] + 48'h20, 0, n, moved,
                      $sformatf("traffic on port %0d", traffic_ports[i])));
    s2r_traffic_on = 1;
    fork
      s2r_traffic(pages, traffic_ports, n, moved, trial);
    join_none
  end
  while (s2r_accept == 0) @(negedge clk);
  if (offset < 0) begin
    wait_seq(first);
    wait_idle();
    answer = int'(s2r_answer - s2r_accept);
    r = seq_rsp.exists(first) ? seq_rsp[first] : '{default: 0};
    exp = model.expect_now(n, x + 48'h18, ACC_LOAD, 0);
    if (!model.same_result(exp, r))
      s2r_fail($sformatf("lone walk: got %s, expected %s", rsp_str(r), rsp_str(exp)));
    s2r_looks.delete();
    s2r_armed = 0;
    return;
  end

  // Stop the traffic, commit R1 on both cores, then raise the command
  while (s2r_cycle < s2r_accept + 48'(offset)) @(negedge clk);
  s2r_traffic_on = 0;
  s2r_commit_and_flush(c1, vmid, s2r_clear, n.s2root, done_cycle);
  @(negedge clk);

  // Look up X and the traffic pages on every port at once, while walks of R0 may still run
  if (early)
    for (int p = 0; p < 3 * (c1 + 1); p++)
      void'(s2r_issue(p, pages[p%6] + 48'(16 * p + 8), 0, n, moved,
                      $sformatf("port %0d right after inv_done", p)));
  s2r_wait_looks();
  wait_idle();
  repeat (8) @(posedge clk);

  // Look up every page on every port, stores on the data ports, and the alias Y
  for (int p = 0; p < 3 * (c1 + 1); p++)
    foreach (pages[k])
      void'(s2r_issue(p, pages[k] + 48'(16 * p + 'h200), p % 3 != 0 && k % 2 == 1, n, moved,
                      $sformatf("port %0d after the first answers", p)));
  for (int c = 0; c <= c1; c++)
    void'(s2r_issue(3 * c + 2, y + 48'(16 * c + 'h300), 0, n, moved,
                    $sformatf("alias Y on port %0d", 3 * c + 2)));
  s2r_wait_looks();
  wait_idle();
  repeat (4) @(posedge clk);
  answer = int'(s2r_answer - s2r_accept);

  // Check the answers and the reads of R0
  wrong = s2r_check_looks(done_cycle, s2r_clear, where, after);
  s2r_check_reads(where);
  if (early && after < 3 * (c1 + 1)) begin
    s2r_fail($sformatf("%s: stimulus error, %0d lookups accepted after inv_done", where, after));
    s2r_stimulus_errors++;
  end
  if (s2r_commit_first == 0 || s2r_commit_last >= s2r_inv_accept) begin
    s2r_fail($sformatf("%s: stimulus error, the commits did not precede the command", where));
    s2r_stimulus_errors++;
  end
  if (seq_rsp.exists(first)) begin
    r = seq_rsp[first];
    if (r.status == STATUS_FAULT) s2r_first_fault++;
    else if (model.same_result(s2r_looks[0].new_rsp, r)) s2r_first_other++;
  end

  // Place the command on the first walk
  s2r_trials++;
  if (s2r_answer != 0 && s2r_inv_accept > s2r_answer) begin
    kind = "after the first answer";
    s2r_after_answer++;
  end else if (s2r_first_read == 0 || s2r_inv_accept <= s2r_first_read) begin
    kind = "before the first read";
    s2r_before_read++;
  end else if (s2r_starts_after > 0) begin
    kind = "walk restarted";
    s2r_restarted++;
  end else begin
    kind = "in flight, no new start read";
    s2r_unrestarted++;
  end
  if (s2r_old_after_done > 0) s2r_old_after++;
  if (wrong > 0 || s2r_old_unowned > 0)
    s2r_bad_points.push_back(early ? $sformatf("%0de", offset) : $sformatf("%0d", offset));
  s2r_wrong_lookups += wrong;
  s2r_late_lookups += after;
  $display("s2_root_move: %s: commits %0d and %0d, command %0d, done %0d, first read %0d, first answer %0d after %0d reads, start word read %0d before and %0d after the command, %0d lookups outstanding at the command, %0d reads of R0 after inv_done (%0d with none outstanding), %s, %0d of %0d lookups wrong (%0d after inv_done)",
           where, s2r_commit_first - s2r_accept, s2r_commit_last - s2r_accept,
           s2r_inv_accept - s2r_accept, s2r_inv_done - s2r_accept,
           s2r_first_read == 0 ? -1 : s2r_first_read - s2r_accept, answer, s2r_reads,
           s2r_starts_before, s2r_starts_after, s2r_at_cmd_total, s2r_old_after_done,
           s2r_old_unowned, kind, wrong, s2r_looks.size(), after);
  s2r_looks.delete();
  s2r_armed = 0;
endtask

static task automatic test_s2_root_move();
  int first_offset, last_offset, step, latency, walk_time;
  int answer;
  int trial = 0;
  bit [47:0] ipa_base = new_ipa_chunk();
  bit [47:0] pa_base = new_pa_chunk();
  s2r_quiesced = $test$plusargs("quiesced");
  s2r_clear = $test$plusargs("clear_old_root");
  if (!$value$plusargs("first_offset=%d", first_offset)) first_offset = -1;
  if (!$value$plusargs("last_offset=%d", last_offset)) last_offset = -1;
  if (!$value$plusargs("step=%d", step)) step = 12;
  if (!$value$plusargs("latency=%d", latency)) latency = 30;

  // Tables without A, D or AF updates, memory without back-pressure
  build.table_a = 1;
  build.table_af = 1;
  u_mem.fixed_latency = latency;
  u_mem.ready_percent = 100;
  s2r_port = 1;
  s2r_inv_core = (NUM_CORES > 1) ? 1 : 0;
  s2r_start_monitor();

  // Time a lone cold walk
  s2r_trial(trial, -1, 0, ipa_base, pa_base, walk_time);
  $display("s2_root_move: %0d-cycle reads, lone cold nested walk: first read %0d cycles after acceptance, answer after %0d, %0d reads",
           latency, s2r_first_read - s2r_accept, walk_time, s2r_reads);
  if (s2r_reads != 24) fail($sformatf("lone cold nested walk made %0d reads, not 24", s2r_reads));

  // Move the root only after the first answer when the run keeps the rule of Contexts
  if (first_offset < 0) first_offset = s2r_quiesced ? walk_time + 1 : 0;
  if (last_offset < 0) last_offset = s2r_quiesced ? walk_time + 129 : walk_time + 16;
  if (s2r_quiesced) step = 8;

  // Sweep the commit and the command over the walk, with and without lookups at inv_done
  $display("s2_root_move: commit and INV_S2_VMID from %0d to %0d cycles after acceptance, every %0d cycles%s",
           first_offset, last_offset, step,
           s2r_quiesced ? ", no other traffic" : ", five ports looking up five more pages");
  for (int offset = first_offset; offset <= last_offset; offset += step)
    for (int early = 0; early < 2; early++) begin
      trial++;
      s2r_trial(trial, offset, early[0], ipa_base, pa_base, answer);
    end
  u_mem.fixed_latency = 0;
  u_mem.ready_percent = 70;

  $display("s2_root_move: %0d trials: command before the first read %0d, restarted walk %0d, in flight without a new start read %0d, after the first answer %0d; R0 read after inv_done in %0d",
           s2r_trials, s2r_before_read, s2r_restarted, s2r_unrestarted, s2r_after_answer,
           s2r_old_after);
  $display("s2_root_move: %0d wrong answers, %0d lookups accepted after inv_done, the first lookup under R0 answered with the R1 frame in %0d trials and with a fault in %0d, %0d stimulus errors",
           s2r_wrong_lookups, s2r_late_lookups, s2r_first_other, s2r_first_fault,
           s2r_stimulus_errors);
  if (s2r_bad_points.size() > 0) begin
    string text = "";
    foreach (s2r_bad_points[k]) text = {text, " ", s2r_bad_points[k]};
    $display("s2_root_move: %0d of %0d trials failed, at offsets (e: with lookups at inv_done)%s",
             s2r_bad_points.size(), s2r_trials, text);
  end
  if (s2r_quiesced) begin
    if (s2r_trials == 0 || s2r_after_answer != s2r_trials)
      fail($sformatf("%0d of %0d trials moved the root after the first answer, so not every trial kept the rule",
                     s2r_after_answer, s2r_trials));
  end else if (s2r_restarted == 0) begin
    fail("no trial restarted the first walk, so the race was not reached");
  end
  if (!s2r_clear && s2r_first_fault > 0)
    fail($sformatf("the first lookup faulted in %0d trials with both roots valid", s2r_first_fault));
endtask

// A VM of the reuse chain: one context per core, the same PCIDs in every VM
typedef struct {
  ctx_t core_ctx[2];
  bit [47:0] pa_base;
} s2r_vm_t;

static function automatic s2r_vm_t s2r_new_vm(bit [15:0] vmid, bit nested, bit [47:0] va[$],
                                              bit glob[$], bit [1:0] gsize[$],
                                              bit [47:0] ipa_base);
  s2r_vm_t vm;
  ctx_t c = nested ? make_nested(vmid, 12'h001) : make_s2off(vmid, 12'h001);
  hattr_t h = build.hattr(1, 1, 1, 1, 0, MT_WB, 1);
  vm.pa_base = new_pa_chunk();
  foreach (va[j]) begin
    gattr_t g = build.gattr(1, 1, 0, glob[j], 0, 0, 1, 1);
    bit [47:0] ipa = ipa_base + (48'(j) << 21);
    bit [47:0] pa = vm.pa_base + (48'(j) << 21) + 48'(va[j][20:12]) * 48'h1000;
    map_va(c, va[j], nested ? ipa : pa, pa, gsize[j], SIZE_4K, g, h);
  end
  vm.core_ctx[0] = c;
  vm.core_ctx[1] = c;
  vm.core_ctx[1].pcid = 12'h002;
  return vm;
endfunction

// The context that both cores run between leaving the old VM and the new VM's
// commit: host native, or a guest of a VMID used in this round only
static function automatic ctx_t s2r_other_ctx(int r, bit [47:0] va[$]);
  ctx_t c = (r % 2 == 1) ? make_host(12'(12'h0a0 + r)) : make_nested(16'(16'h0600 + r), 12'h001);
  bit [47:0] ipa_base = new_ipa_chunk();
  bit [47:0] pa_base = new_pa_chunk();
  foreach (va[j])
    map_va(c, va[j], ipa_base + 48'(j) * 48'h1000, pa_base + 48'(j) * 48'h1000, SIZE_4K, SIZE_4K,
           build.gattr(1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  return c;
endfunction

// Issue a lookup that has exactly one right answer, that of its own context
static function automatic int s2r_issue_exact(int port, bit [47:0] va, bit write, ctx_t c,
                                              string what);
  s2r_look_t l;
  bit [1:0] acc = (port % 3 == 0) ? ACC_FETCH : (write ? ACC_STORE : ACC_LOAD);
  l.seq = issue(port, va, write, 0);
  l.va = va;
  l.new_rsp = model.expect_now(c, va, acc, 0);
  l.old_rsp = l.new_rsp;
  l.what = what;
  l.ctx = c;
  l.exact = 1;
  s2r_looks.push_back(l);
  return l.seq;
endfunction

// Every exact lookup must have been accepted under its own context and give its answer
static function automatic int s2r_check_exact(string where);
  int wrong = 0;
  foreach (s2r_looks[k]) begin
    s2r_look_t l = s2r_looks[k];
    rsp_t r;
    if (!l.exact) continue;
    if (!seq_rsp.exists(l.seq) || !seq_ctx.exists(l.seq)) begin
      s2r_fail($sformatf("%s: %s, va %h: no response", where, l.what, l.va));
      wrong++;
      continue;
    end
    if (!model.same_ctx(seq_ctx[l.seq], l.ctx)) begin
      s2r_fail($sformatf("%s: stimulus error, %s, va %h accepted under %s instead of %s", where,
                         l.what, l.va, model.ctx_text(seq_ctx[l.seq]), model.ctx_text(l.ctx)));
      wrong++;
      continue;
    end
    r = seq_rsp[l.seq];
    if (model.same_result(l.new_rsp, r)) continue;
    wrong++;
    s2r_fail($sformatf("%s: %s, va %h accepted cycle %0d (%s): seen %s, expected %s", where,
                       l.what, l.va, seq_accept[l.seq], model.ctx_text(l.ctx), rsp_str(r),
                       rsp_str(l.new_rsp)));
  end
  return wrong;
endfunction

// Wait until every lookup of a list is accepted
static task automatic s2r_wait_accepted(int seqs[$]);
  foreach (seqs[k]) while (!seq_accept.exists(seqs[k])) @(negedge clk);
endtask

static function automatic string s2r_mode_text(ctx_t c);
  case (c.mode)
    MODE_HOST: return "host";
    MODE_NESTED: return "nested";
    default: return "stage 2 off";
  endcase
endfunction

static function automatic longint s2r_answer_cycle(int seq);
  return seq_latency.exists(seq) ? seq_accept[seq] + seq_latency[seq] : -1;
endfunction

// Reuse one VMID for a chain of VMs with their own guest and stage-2 tables,
// global pages included, and the same PCIDs and IPAs. In each round the old
// VM has walks of cold pages in flight, both cores leave it for another
// context, INV_S2_VMID ends it, and both cores commit the new VM after
// inv_done. Every lookup has one right answer: the old VM's lookups that of
// the old VM's tables, whenever they are answered, and every other lookup
// that of its own context.
static task automatic test_vmid_reuse();
  int rounds, nested_rounds, hold;
  bit [15:0] vmid = 16'h05a5;
  bit [47:0] va[$];
  bit glob[$];
  bit [1:0] gsize[$];
  bit [47:0] ipa_base = new_ipa_chunk();
  s2r_vm_t vms[$];
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  int total_wrong = 0;
  int raced = 0;
  int total_overlap = 0;
  int offsets[$] = '{0, 24, 60, 120, 200, 320, 480, 700, 16, 90, 260, 560};
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
  if (!$value$plusargs("hold=%d", hold)) hold = 3000;
  nested_rounds = rounds - 3;
  build.table_a = 1;
  build.table_af = 1;
  u_mem.fixed_latency = 30;
  u_mem.ready_percent = 100;
  s2r_inv_core = c1;
  s2r_start_monitor();

  // Global 4 KiB pages, a global 2 MiB page and non-global pages at the same VAs in every VM
  for (int j = 0; j < 3; j++) begin
    va.push_back(region(60) + (48'(j) << 21) + 48'h5000);
    glob.push_back(1);
    gsize.push_back(SIZE_4K);
  end
  va.push_back(region(61));
  glob.push_back(1);
  gsize.push_back(SIZE_2M);
  for (int j = 0; j < 3; j++) begin
    va.push_back(region(62) + (48'(j) << 21) + 48'h7000);
    glob.push_back(0);
    gsize.push_back(SIZE_4K);
  end

  vms.push_back(s2r_new_vm(vmid, 1, va, glob, gsize, ipa_base));
  for (int c = 0; c <= c1; c++) set_ctx(c, vms[0].core_ctx[c]);
  $display("vmid_reuse: VMID %0d reused by %0d VMs, %0d pages each (4 global), the last %0d with stage 2 off, guest leaf reads of two old pages held %0d cycles",
           vmid, rounds + 1, va.size(), rounds - nested_rounds, hold);

  for (int r = 1; r <= rounds; r++) begin
    s2r_vm_t old_vm = vms[r-1];
    s2r_vm_t new_vm;
    ctx_t other = s2r_other_ctx(r, va);
    int offset = (r <= nested_rounds) ? offsets[(r-1)%offsets.size()] : 10 * (r - nested_rounds - 1);
    int held[2] = '{r % va.size(), (r + 3) % va.size()};
    int old_seq[$];
    int old_page[$];
    int other_seq[$];
    int new_seq[$];
    int new_page[$];
    longint leave_last, done_cycle, new_first;
    int inv_seq, wrong, overlap;
    string where = $sformatf("round %0d offset %0d", r, offset);
    new_vm = s2r_new_vm(vmid, r <= nested_rounds, va, glob, gsize, ipa_base);
    vms.push_back(new_vm);

    // Check that the two VMs and the other context answer every page differently
    for (int c = 0; c <= c1; c++)
      foreach (va[j]) begin
        rsp_t e0 = model.expect_now(old_vm.core_ctx[c], va[j], ACC_LOAD, 0);
        rsp_t e1 = model.expect_now(new_vm.core_ctx[c], va[j], ACC_LOAD, 0);
        rsp_t e2 = model.expect_now(other, va[j], ACC_LOAD, 0);
        if (e0.status != STATUS_OK || e1.status != STATUS_OK || e2.status != STATUS_OK ||
            e0.pa == e1.pa || e0.pa == e2.pa || e1.pa == e2.pa)
          s2r_fail($sformatf("%s: stimulus error, page %h gives %s, %s and %s", where, va[j],
                             rsp_str(e0), rsp_str(e1), rsp_str(e2)));
      end

    // Empty the caches of the old VM, so that its lookups below walk cold
    invalidate(0, INV_S2_VMID, 0, 0, vmid);
    wait_idle();
    s2r_arm(0, 0);
    if (old_vm.core_ctx[0].mode == MODE_NESTED) s2r_retire(old_vm.core_ctx[0].s2root, 0);
    else s2r_retire(old_vm.core_ctx[0].groot, 1);

    // Hold the guest leaf reads of two old pages, so that their walks go on
    // after the new VM's first walks have filled the walk caches
    foreach (held[k])
      mem.stall[guest_leaf_addr(old_vm.core_ctx[0], va[held[k]],
                                gsize[held[k]] == SIZE_2M ? 2 : 3) >> 3] = hold;

    // Old VM lookups of every page, all accepted before the switch
    @(negedge clk);
    for (int p = 0; p < 3 * (c1 + 1); p++)
      for (int j = p % 2; j < va.size(); j += 2) begin
        old_seq.push_back(s2r_issue_exact(p, va[j] + 48'(8 * p), p % 3 == 2 && j % 3 == 0,
                                          old_vm.core_ctx[p/3],
                                          $sformatf("old VM on port %0d", p)));
        old_page.push_back(j);
      end
    s2r_wait_accepted(old_seq);
    repeat (offset) @(negedge clk);

    // Leave the old VM on both cores, with lookups of the other context behind each switch
    for (int c = 0; c <= c1; c++) begin
      set_ctx(c, other);
      for (int p = 3 * c; p < 3 * c + 3; p++)
        for (int j = p % 3; j < va.size(); j += 3)
          other_seq.push_back(s2r_issue_exact(p, va[j] + 48'(8 * p + 'h80), 0, other,
                                              $sformatf("other context on port %0d", p)));
    end
    leave_last = s2r_commit_last;

    // End the old VM
    inv_seq = invalidate_nb(s2r_inv_core, INV_S2_VMID, 0, 0, vmid);
    wait_inv(inv_seq);
    done_cycle = s2r_done_cycle(s2r_inv_core, inv_seq);
    s2r_wait_accepted(other_seq);

    // Commit the new VM on each core and look up every page on its ports at once
    for (int c = 0; c <= c1; c++) begin
      set_ctx(c, new_vm.core_ctx[c]);
      if (c == 0) new_first = s2r_commit_last;
      for (int p = 3 * c; p < 3 * c + 3; p++)
        foreach (va[j]) begin
          new_seq.push_back(s2r_issue_exact(p, va[j] + 48'(8 * p + 'h100), 0,
                                            new_vm.core_ctx[c],
                                            $sformatf("new VM on port %0d at its commit", p)));
          new_page.push_back(j);
        end
    end
    s2r_wait_looks();
    wait_idle();
    repeat (8) @(posedge clk);

    // New VM lookups and stores on every port once the old walks have ended
    for (int p = 0; p < 3 * (c1 + 1); p++)
      foreach (va[j])
        void'(s2r_issue_exact(p, va[j] + 48'(8 * p + 'h200), p % 3 != 0 && j % 2 == 0,
                              new_vm.core_ctx[p/3], $sformatf("new VM on port %0d later", p)));
    s2r_wait_looks();
    wait_idle();
    foreach (held[k])
      mem.stall.delete(guest_leaf_addr(old_vm.core_ctx[0], va[held[k]],
                                       gsize[held[k]] == SIZE_2M ? 2 : 3) >> 3);

    // Count the old lookups answered after a new VM lookup of the same page on the same core
    overlap = 0;
    foreach (old_seq[k]) begin
      longint old_answer = s2r_answer_cycle(old_seq[k]);
      bit seen = 0;
      foreach (new_seq[i]) begin
        longint new_answer = s2r_answer_cycle(new_seq[i]);
        if (new_page[i] == old_page[k] && seq_port[new_seq[i]] / 3 == seq_port[old_seq[k]] / 3 &&
            new_answer >= 0 && new_answer < old_answer)
          seen = 1;
      end
      if (seen) overlap++;
    end

    // Check every answer, the reads of the old tables and the order of the stimulus
    wrong = s2r_check_exact(where);
    s2r_check_reads(where);
    if (leave_last == 0 || leave_last >= s2r_inv_accept)
      s2r_fail($sformatf("%s: stimulus error, the switch away from the old VM did not precede the command",
                         where));
    if (new_first <= s2r_inv_done)
      s2r_fail($sformatf("%s: stimulus error, the new VM was committed before inv_done", where));
    if (s2r_at_cmd_total == 0)
      s2r_fail($sformatf("%s: stimulus error, no old VM lookup was outstanding at the command",
                         where));
    if (s2r_old_after_cmd > 0) raced++;
    total_overlap += overlap;
    total_wrong += wrong;
    $display("vmid_reuse: %s, %s to %s through %s: %0d old VM lookups outstanding at the command, %0d answered after a new VM lookup of their page, %0d reads of the old tables after the command (%0d after inv_done, %0d with none outstanding), new VM committed %0d cycles after inv_done, %0d of %0d lookups wrong",
             where, s2r_mode_text(old_vm.core_ctx[0]), s2r_mode_text(new_vm.core_ctx[0]),
             other.mode == MODE_HOST ? s2r_mode_text(other) : $sformatf("VMID %0d", other.vmid),
             s2r_at_cmd_total, overlap,
             s2r_old_after_cmd, s2r_old_after_done, s2r_old_unowned, new_first - s2r_inv_done,
             wrong, s2r_looks.size());
    s2r_looks.delete();
    s2r_armed = 0;
  end
  u_mem.fixed_latency = 0;
  u_mem.ready_percent = 70;
  $display("vmid_reuse: %0d rounds, %0d with old walks reading after the command, %0d old lookups answered after the new VM's answer of their page, %0d wrong",
           rounds, raced, total_overlap, total_wrong);
  if (raced == 0) fail("no round had an old walk in flight at the command, so the race was not reached");
  if (total_overlap == 0)
    fail("no old lookup outlasted a new VM walk of its page, so the shared walk caches were not reached");
endtask

// A store merged into a load's miss of a page whose D bit is clear replays
// after the load's fill. The move lands while the load walks, so the store
// walks again through R0 after inv_done.
static task automatic test_mark_store_replay();
  int first_offset, last_offset, step, walk_time;
  int trial = 0;
  int replayed_after = 0;
  int total_wrong = 0;
  bit [47:0] ipa_base = new_ipa_chunk();
  bit [47:0] pa_base = new_pa_chunk();
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  if (!$value$plusargs("first_offset=%d", first_offset)) first_offset = 0;
  if (!$value$plusargs("step=%d", step)) step = 24;
  build.table_a = 1;
  build.table_af = 1;
  u_mem.fixed_latency = 30;
  u_mem.ready_percent = 100;
  s2r_port = 1;
  s2r_inv_core = c1;
  s2r_start_monitor();
  walk_time = 24 * 32 + 40;
  if (!$value$plusargs("last_offset=%d", last_offset)) last_offset = walk_time;
  $display("mark_store_replay: load and store of one clean page, commit and INV_S2_VMID from %0d to %0d cycles after the load, every %0d cycles",
           first_offset, last_offset, step);

  for (int offset = first_offset; offset <= last_offset; offset += step) begin
    bit [15:0] vmid = 16'(16'h700 + trial);
    ctx_t n = make_nested(vmid, 12'h0c);
    ctx_t moved;
    bit [47:0] x = region(54) + 48'h0000_0012_3000;
    bit [47:0] y = x + 48'h0000_0020_0000;
    bit [47:0] ipa_x = ipa_base + 48'(trial) * 48'h1000;
    bit [47:0] pa_old = pa_base + 48'(trial) * 48'h2000;
    bit [47:0] leaf;
    longint done_cycle;
    longint done_ps;
    int load, store, wrong, after;
    bit d_after;
    string where = $sformatf("trial %0d offset %0d", trial, offset);
    trial++;

    // The guest leaf has A set and D clear
    map_va(n, x, ipa_x, pa_old, SIZE_4K, SIZE_4K, build.gattr(1, 1, 0, 0, 0, 0, 1, 0),
           build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
    build.guest_map(1, n.s2root, n.groot, y, ipa_x, SIZE_4K, build.gattr(1, 1, 0, 0, 0, 0, 1, 1));
    moved = n;
    moved.s2root = wc_copy_host(n.s2root);
    wc_repoint_s2(moved.s2root, ipa_x, pa_old + 48'h1000);
    leaf = guest_leaf_addr(n, x, 3);
    set_ctx(0, n);
    set_ctx(c1, n);
    for (int c = 0; c <= c1; c++) begin
      reg_write(core_reg(c, CORE_S2ROOT_LO), {moved.s2root[19:0], 12'd0});
      reg_write(core_reg(c, CORE_S2ROOT_HI), {16'd0, moved.s2root[35:20]});
    end
    wait_idle();
    repeat (8) @(posedge clk);

    // Load on data port 0, then a store on data port 1 that joins its miss
    s2r_arm(0, 1);
    s2r_retire(n.s2root, 0);
    @(negedge clk);
    load = s2r_issue(1, x + 48'h40, 0, n, moved, "load under R0");
    while (s2r_accept == 0) @(negedge clk);
    store = s2r_issue(2, x + 48'h48, 1, n, moved, "store under R0, joined to the load");
    while (s2r_cycle < s2r_accept + 48'(offset)) @(negedge clk);
    s2r_commit_and_flush(c1, vmid, 0, 0, done_cycle);
    done_ps = model.invs[model.invs.size()-1].done_ps;
    @(negedge clk);

    // Loads right away on the ports of the other TLBs, whose own fills under R1
    // would replace an R0 entry in the DTLB, then loads and stores on every
    // port and loads of the alias Y, which shares the IPA page of X
    for (int p = 0; p < 3 * (c1 + 1); p++)
      if (p == 0 || p >= 3)
        void'(s2r_issue(p, x + 48'(16 * p + 'h100), 0, n, moved,
                        $sformatf("port %0d right after inv_done", p)));
    s2r_wait_looks();
    wait_idle();
    d_after = mem.set_since(leaf[47:3], done_ps);
    repeat (8) @(posedge clk);
    for (int k = 0; k < 2; k++)
      for (int p = 0; p < 3 * (c1 + 1); p++)
        void'(s2r_issue(p, x + 48'(16 * p + 'h200 + 'h400 * k), p % 3 != 0 && (k + p) % 2 == 1,
                        n, moved, $sformatf("port %0d later", p)));
    for (int c = 0; c <= c1; c++)
      void'(s2r_issue(3 * c + 1, y + 48'(16 * c + 'h80), 0, n, moved,
                      $sformatf("alias Y on port %0d", 3 * c + 1)));
    s2r_wait_looks();
    wait_idle();

    wrong = s2r_check_looks(done_cycle, 0, where, after);
    s2r_check_reads(where);
    if (d_after) replayed_after++;
    total_wrong += wrong;
    $display("mark_store_replay: %s: command %0d, done %0d, load answered %0d, store answered %0d cycles after the load's acceptance, D set after inv_done %0d, %0d reads of R0 after inv_done (%0d with none outstanding), %0d of %0d lookups wrong (%0d after inv_done)",
             where, s2r_inv_accept - s2r_accept, s2r_inv_done - s2r_accept,
             seq_latency.exists(load) ? seq_latency[load] : -1,
             seq_latency.exists(store) ? seq_accept[store] + seq_latency[store] - seq_accept[load] : -1,
             d_after, s2r_old_after_done, s2r_old_unowned, wrong, s2r_looks.size(), after);
    s2r_looks.delete();
    s2r_armed = 0;
  end
  u_mem.fixed_latency = 0;
  u_mem.ready_percent = 70;
  $display("mark_store_replay: %0d trials, the store walked through R0 after inv_done in %0d, %0d wrong answers",
           trial, replayed_after, total_wrong);
  if (replayed_after == 0)
    fail("no store walked after inv_done, so the replay across the command was not reached");
endtask

// Each DTLB holds eight misses of another VMID, so the misses of X wait in
// their pending slots through the move and take miss-queue entries after it.
static task automatic test_mark_mq_full();
  int trial = 0;
  int waited = 0;
  int total_wrong = 0;
  int offsets[$] = '{0, 8, 24, 48, 96, 160, 240, 320};
  bit [47:0] ipa_base = new_ipa_chunk();
  bit [47:0] pa_base = new_pa_chunk();
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  gattr_t g = build.gattr(1, 1, 0, 0, 0, 0, 1, 1);
  hattr_t h = build.hattr(1, 1, 1, 1, 0, MT_WB, 1);
  build.table_a = 1;
  build.table_af = 1;
  u_mem.fixed_latency = 30;
  u_mem.ready_percent = 100;
  s2r_inv_core = c1;
  s2r_start_monitor();
  $display("mark_mq_full: eight misses of another VMID in each DTLB, then misses of three pages under R0, commit and INV_S2_VMID at %0d offsets",
           offsets.size());

  foreach (offsets[t]) begin
    int offset = offsets[t];
    bit [15:0] vmid = 16'(16'h780 + t);
    ctx_t n = make_nested(vmid, 12'h0c);
    ctx_t f = make_nested(16'(16'h7c0 + t), 12'h0d);
    ctx_t moved;
    bit [47:0] x[3];
    int filler[$];
    int data_seq[$];
    longint done_cycle;
    int wrong, after, answered_after;
    bit [47:0] trial_ipa = ipa_base + 48'(t) * 48'h8000;
    bit [47:0] trial_pa = pa_base + 48'(t) * 48'h10000;
    string where = $sformatf("trial %0d offset %0d", t, offset);
    trial++;

    // Three pages under R0 and R1, sixteen pages of the filler context
    foreach (x[j]) begin
      x[j] = region(55) + (48'(j) << 21) + 48'h9000;
      map_va(n, x[j], trial_ipa + 48'(j) * 48'h1000, trial_pa + 48'(j) * 48'h2000, SIZE_4K,
             SIZE_4K, g, h);
    end
    moved = n;
    moved.s2root = wc_copy_host(n.s2root);
    foreach (x[j])
      wc_repoint_s2(moved.s2root, trial_ipa + 48'(j) * 48'h1000,
                    trial_pa + 48'(j) * 48'h2000 + 48'h1000);
    for (int k = 0; k < 16; k++)
      map_va(f, region(56) + (48'(k) << 21) + 48'(k) * 48'h1000, trial_ipa + 48'h4_0000 +
             48'(k) * 48'h1000, trial_pa + 48'h8000 + 48'(k) * 48'h1000, SIZE_4K, SIZE_4K, g, h);

    // Fill both DTLB miss queues with cold misses of the filler context
    set_ctx(0, f);
    set_ctx(c1, f);
    wait_idle();
    repeat (8) @(posedge clk);
    s2r_arm(0, 0);
    s2r_retire(n.s2root, 0);
    @(negedge clk);
    for (int c = 0; c <= c1; c++)
      for (int k = 0; k < 8; k++)
        filler.push_back(issue(3 * c + 1 + k % 2, region(56) + (48'(8 * c + k) << 21) +
                               48'(8 * c + k) * 48'h1000 + 48'h10, 0, 0));
    foreach (filler[k]) while (!seq_accept.exists(filler[k])) @(negedge clk);

    // Switch to R0 with R1 in the shadow registers, then miss on X on the data ports
    set_ctx(0, n);
    set_ctx(c1, n);
    for (int c = 0; c <= c1; c++) begin
      reg_write(core_reg(c, CORE_S2ROOT_LO), {moved.s2root[19:0], 12'd0});
      reg_write(core_reg(c, CORE_S2ROOT_HI), {16'd0, moved.s2root[35:20]});
    end
    @(negedge clk);
    for (int c = 0; c <= c1; c++)
      for (int j = 0; j < 2; j++) begin
        data_seq.push_back(s2r_issue(3 * c + 1, x[j] + 48'(16 * c + 8), 0, n, moved,
                                     $sformatf("R0 load on port %0d behind a full miss queue",
                                               3 * c + 1)));
        data_seq.push_back(s2r_issue(3 * c + 2, x[j+1] + 48'(16 * c + 'h28), j == 1, n, moved,
                                     $sformatf("R0 %s on port %0d behind a full miss queue",
                                               j == 1 ? "store" : "load", 3 * c + 2)));
      end
    foreach (data_seq[k]) while (!seq_accept.exists(data_seq[k])) @(negedge clk);
    repeat (offset) @(negedge clk);
    s2r_commit_and_flush(c1, vmid, 0, 0, done_cycle);
    @(negedge clk);

    // Loads of X on every port at once, then loads and stores on every port
    for (int p = 0; p < 3 * (c1 + 1); p++)
      foreach (x[j])
        void'(s2r_issue(p, x[j] + 48'(16 * p + 'h100), 0, n, moved,
                        $sformatf("port %0d right after inv_done", p)));
    s2r_wait_looks();
    foreach (filler[k]) wait_seq(filler[k]);
    wait_idle();
    repeat (8) @(posedge clk);
    for (int p = 0; p < 3 * (c1 + 1); p++)
      foreach (x[j])
        void'(s2r_issue(p, x[j] + 48'(16 * p + 'h300), p % 3 != 0 && j != 1, n, moved,
                        $sformatf("port %0d later", p)));
    s2r_wait_looks();
    wait_idle();

    // The R0 misses must have waited: no R0 read before the command, answers after inv_done
    answered_after = 0;
    foreach (data_seq[k])
      if (seq_latency.exists(data_seq[k]) &&
          seq_accept[data_seq[k]] + seq_latency[data_seq[k]] > done_cycle)
        answered_after++;
    if (s2r_old_before_cmd > 0 || answered_after == 0) begin
      s2r_fail($sformatf("%s: stimulus error, %0d reads of R0 before the command and %0d of %0d R0 misses answered after inv_done, so the misses did not wait for the miss queue",
                         where, s2r_old_before_cmd, answered_after, data_seq.size()));
    end else waited++;
    wrong = s2r_check_looks(done_cycle, 0, where, after);
    s2r_check_reads(where);
    total_wrong += wrong;
    $display("mark_mq_full: %s: %0d R0 misses waiting, command %0d cycles after the last, %0d of them answered after inv_done, %0d reads of R0 after inv_done (%0d with none outstanding), %0d of %0d lookups wrong (%0d after inv_done)",
             where, data_seq.size(), offset, answered_after, s2r_old_after_done,
             s2r_old_unowned, wrong, s2r_looks.size(), after);
    s2r_looks.delete();
    s2r_armed = 0;
  end
  u_mem.fixed_latency = 0;
  u_mem.ready_percent = 70;
  $display("mark_mq_full: %0d trials, %0d with the R0 misses held through the command, %0d wrong answers",
           trial, waited, total_wrong);
endtask

static task automatic run_s2root_test(string name, output bit found);
  found = 1;
  case (name)
    "vmid_reuse": test_vmid_reuse();
    "mark_store_replay": test_mark_store_replay();
    "mark_mq_full": test_mark_mq_full();
    default: found = 0;
  endcase
endtask
