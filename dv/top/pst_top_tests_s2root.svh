// Stage-2 root move against a nested walk

static bit s2r_on = 0;
static longint s2r_cycle = 0;
static int s2r_port = 1;
static int s2r_inv_core = 0;
static bit s2r_armed = 0;
static bit [3:0] s2r_id = 0;
static bit [35:0] s2r_old_root = 0;
static bit [47:0] s2r_start_word = 0;
static longint s2r_accept = 0;
static longint s2r_answer = 0;
static longint s2r_first_read = 0;
static longint s2r_last_old_read = 0;
static int s2r_reads = 0;
static int s2r_starts_before = 0;
static int s2r_starts_after = 0;
static int s2r_old_after_done = 0;
static longint s2r_commit_first = 0;
static longint s2r_commit_last = 0;
static longint s2r_inv_valid = 0;
static longint s2r_inv_accept = 0;
static longint s2r_inv_done = 0;

// Time the first lookup, the reads of the old root, the commits and the command on one count
static task automatic s2r_monitor();
  while (s2r_on) begin
    @(posedge clk);
    s2r_cycle++;
    if (!s2r_armed) continue;
    if (s2r_accept == 0 && lk_req_valid[s2r_port] && lk_req_ready[s2r_port]) begin
      s2r_accept = s2r_cycle;
      s2r_id = lk_req_id[s2r_port*LK_ID_W+:LK_ID_W];
    end else if (s2r_accept != 0 && s2r_answer == 0 && lk_rsp_valid[s2r_port] &&
                 lk_rsp_id[s2r_port*LK_ID_W+:LK_ID_W] == s2r_id)
      s2r_answer = s2r_cycle;
    if (m_axi_arvalid && m_axi_arready && s2r_accept != 0) begin
      if (s2r_answer == 0) s2r_reads++;
      if (s2r_first_read == 0) s2r_first_read = s2r_cycle;
      if (m_axi_araddr == s2r_start_word) begin
        if (s2r_inv_accept == 0) s2r_starts_before++;
        else s2r_starts_after++;
      end
      if (m_axi_araddr[47:12] == s2r_old_root) begin
        s2r_last_old_read = s2r_cycle;
        if (s2r_inv_done != 0) s2r_old_after_done++;
      end
    end
    if (apb_psel && apb_penable && apb_pready && apb_pwrite)
      for (int c = 0; c < NUM_CORES; c++)
      if (apb_paddr == core_reg(c, CORE_COMMIT) && apb_pwdata[0]) begin
        if (s2r_commit_first == 0) s2r_commit_first = s2r_cycle;
        s2r_commit_last = s2r_cycle;
      end
    if (inv_req_valid[s2r_inv_core] && s2r_inv_valid == 0) s2r_inv_valid = s2r_cycle;
    if (inv_req_valid[s2r_inv_core] && inv_req_ready[s2r_inv_core] && s2r_inv_accept == 0)
      s2r_inv_accept = s2r_cycle;
    if (inv_done[s2r_inv_core] && s2r_inv_accept != 0 && s2r_inv_done == 0)
      s2r_inv_done = s2r_cycle;
  end
endtask

static function automatic void s2r_arm(bit [35:0] old_root, bit [47:0] start_word);
  s2r_armed = 1;
  s2r_old_root = old_root;
  s2r_start_word = start_word;
  s2r_accept = 0;
  s2r_answer = 0;
  s2r_first_read = 0;
  s2r_last_old_read = 0;
  s2r_reads = 0;
  s2r_starts_before = 0;
  s2r_starts_after = 0;
  s2r_old_after_done = 0;
  s2r_commit_first = 0;
  s2r_commit_last = 0;
  s2r_inv_valid = 0;
  s2r_inv_accept = 0;
  s2r_inv_done = 0;
endfunction

// Results of the sweep
static int s2r_trials = 0;
static bit s2r_clear = 0;
static bit s2r_quiesced = 0;
static int s2r_first_fault = 0;
static int s2r_first_new = 0;
static int s2r_before_read = 0;
static int s2r_restarted = 0;
static int s2r_unrestarted = 0;
static int s2r_after_answer = 0;
static int s2r_old_after = 0;
static int s2r_wrong_lookups = 0;
static int s2r_first_wrong = 0;
static string s2r_bad_points[$];
static int s2r_stimulus_errors = 0;

// Print every failed check of this test. The testbench prints only the first 30.
static function automatic void s2r_fail(string msg);
  fail(msg);
  if (errors > 30) $display("s2_root_move: FAIL: %s", msg);
endfunction

// A lookup must return the frame that its own stage-2 root maps
static function automatic bit s2r_check(int seq, string what, bit [47:0] va, bit [47:0] pa_own,
                                        bit [47:0] pa_other, string own, string other);
  rsp_t r;
  bit [47:0] expected = pa_own | (va & 48'hFFF);
  if (!seq_rsp.exists(seq)) begin
    s2r_fail($sformatf("%s, va %h: no response, expected frame %h", what, va, expected[47:12]));
    return 0;
  end
  r = seq_rsp[seq];
  if (r.status == STATUS_OK && r.pa == expected) return 1;
  s2r_fail($sformatf("%s, va %h: expected frame %h of %s, seen %s%s", what, va, expected[47:12],
                     own, r.status == STATUS_OK ? $sformatf("frame %h", r.pa[47:12]) : rsp_str(r),
                     r.status == STATUS_OK && r.pa[47:12] == pa_other[47:12] ?
                         {" (the frame of ", other, ")"} : " (no frame of either root)"));
  return 0;
endfunction

// One trial: a cold nested walk of X under the old root R0, and offset cycles
// after its acceptance the commit of the new root R1 on both cores and an
// INV_S2_VMID. Offset -1 moves nothing and times a lone walk.
static task automatic s2r_trial(int trial, int offset, bit early, bit [47:0] ipa_base,
                                bit [47:0] pa_base, output int answer);
  bit [15:0] vmid = 16'(16'h300 + trial);
  ctx_t n = make_nested(vmid, 12'h0c);
  ctx_t moved;
  bit [47:0] x = region(52) + 48'h0000_0045_6000;
  bit [47:0] y = x + 48'h1000;
  bit [47:0] ipa_x = ipa_base + 48'(trial) * 48'h1000;
  bit [47:0] pa_old = pa_base + 48'(trial) * 48'h2000;
  bit [47:0] pa_new = pa_old + 48'h1000;
  gattr_t g = build.gattr(1, 1, 0, 0, 0, 0, 1, 1);
  hattr_t h = build.hattr(1, 1, 1, 1, 0, MT_WB, 1);
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  int first, inv_seq, done_mark;
  int early_seq[$];
  int late_seq[$];
  string early_what[$];
  string late_what[$];
  bit [47:0] early_va[$];
  bit [47:0] late_va[$];
  int wrong = 0;
  bit first_ok;
  rsp_t r, exp;
  string kind;
  string variant = "";
  string first_text = "R0 frame";

  // Build R0 with X and its alias Y on one IPA page, then R1 as a copy with that page moved
  map_va(n, x, ipa_x, pa_old, SIZE_4K, SIZE_4K, g, h);
  build.guest_map(1, n.s2root, n.groot, y, ipa_x, SIZE_4K, g);
  moved = n;
  moved.s2root = wc_copy_host(n.s2root);
  wc_repoint_s2(moved.s2root, ipa_x, pa_new);
  exp = model.expect_now(moved, x, ACC_LOAD, 0);
  if (exp.status != STATUS_OK || exp.pa[47:12] != pa_new[47:12]) begin
    fail($sformatf("trial %0d: stimulus error, R1 gives %s for X, meant frame %h", trial,
                   rsp_str(exp), pa_new[47:12]));
    s2r_stimulus_errors++;
  end
  exp = model.expect_now(n, y, ACC_LOAD, 0);
  if (exp.status != STATUS_OK || exp.pa[47:12] != pa_old[47:12]) begin
    fail($sformatf("trial %0d: stimulus error, R0 gives %s for Y, meant frame %h", trial,
                   rsp_str(exp), pa_old[47:12]));
    s2r_stimulus_errors++;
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

  // Look up X under R0
  s2r_arm(n.s2root, {n.s2root, 12'h000} + {build.index({n.groot, 12'h000}, 0), 3'b000});
  @(negedge clk);
  first = issue(s2r_port, x + 48'h18, 0, 0);
  while (s2r_accept == 0) @(negedge clk);
  if (offset < 0) begin
    wait_seq(first);
    wait_idle();
    answer = int'(s2r_answer - s2r_accept);
    r = seq_rsp.exists(first) ? seq_rsp[first] : '{default: 0};
    if (r.status != STATUS_OK || r.pa != (pa_old | 48'h18))
      fail($sformatf("lone walk: got %s, expected OK pa=%h", rsp_str(r), pa_old | 48'h18));
    return;
  end

  // Commit R1 on both cores, then raise the command
  while (s2r_cycle < s2r_accept + 48'(offset)) @(negedge clk);
  for (int c = 0; c <= c1; c++) reg_write(core_reg(c, CORE_COMMIT), 1);

  // Make the old root unusable before the command, as Moving a stage-2 root asks
  if (s2r_clear)
    for (int w = 0; w < 512; w++)
      if (mem.peek({n.s2root, 12'h000} + 48'(w * 8)) != 0)
        build.set_word({n.s2root, 12'h000} + 48'(w * 8), 64'd0, FMT_HOST);
  inv_seq = invalidate_nb(s2r_inv_core, INV_S2_VMID, 0, 0, vmid);
  wait_inv(inv_seq);
  @(negedge clk);
  done_mark = int'(cycle);

  // Look up X on every port at once, while the first walk may still run
  if (early)
    for (int p = 0; p < 3 * (c1 + 1); p++) begin
      early_va.push_back(x + 48'(16 * p + 8));
      early_seq.push_back(issue(p, early_va[p], 0, 0));
      early_what.push_back($sformatf("trial %0d offset %0d: port %0d right after inv_done", trial,
                                     offset, p));
    end
  wait_seq(first);
  foreach (early_seq[k]) wait_seq(early_seq[k]);
  wait_idle();
  repeat (8) @(posedge clk);

  // Look up X on every port and the alias Y on one port of each core
  for (int p = 0; p < 3 * (c1 + 1); p++) begin
    late_va.push_back(x + 48'(16 * p + 'h200));
    late_seq.push_back(issue(p, late_va[p], 0, 0));
    late_what.push_back($sformatf("trial %0d offset %0d: port %0d after the first answer", trial,
                                  offset, p));
  end
  for (int c = 0; c <= c1; c++) begin
    late_va.push_back(y + 48'(16 * c + 'h300));
    late_seq.push_back(issue(3 * c + 2, late_va[late_va.size()-1], 0, 0));
    late_what.push_back($sformatf("trial %0d offset %0d: alias Y on port %0d", trial, offset,
                                  3 * c + 2));
  end
  foreach (late_seq[k]) wait_seq(late_seq[k]);
  wait_idle();
  repeat (4) @(posedge clk);
  answer = int'(s2r_answer - s2r_accept);

  // Check that only the lookup accepted under R0 reads the R0 root after inv_done, until its answer
  if ((s2r_clear || s2r_quiesced) && s2r_old_after_done > 0 &&
      (s2r_quiesced || s2r_answer == 0 || s2r_last_old_read > s2r_answer))
    s2r_fail($sformatf("trial %0d offset %0d: the R0 root was read %0d cycles after acceptance, after inv_done at %0d and the first answer at %0d",
                       trial, offset, s2r_last_old_read - s2r_accept, s2r_inv_done - s2r_accept,
                       s2r_answer - s2r_accept));

  // Check every lookup accepted after inv_done against R1
  foreach (early_seq[k]) begin
    if (!seq_accept.exists(early_seq[k]) || seq_accept[early_seq[k]] <= done_mark) begin
      s2r_fail($sformatf("%s: accepted before the cycle after inv_done", early_what[k]));
      s2r_stimulus_errors++;
    end
    if (!s2r_check(early_seq[k], early_what[k], early_va[k], pa_new, pa_old, "R1", "R0")) wrong++;
  end
  foreach (late_seq[k])
  if (!s2r_check(late_seq[k], late_what[k], late_va[k], pa_new, pa_old, "R1", "R0")) wrong++;

  // The first lookup was accepted under R0. With the old root cleared it can
  // also end with the new root's frame or a fault.
  first_ok = 1;
  if (s2r_clear && seq_rsp.exists(first) && seq_rsp[first].status == STATUS_FAULT) begin
    s2r_first_fault++;
  end else if (s2r_clear && seq_rsp.exists(first) && seq_rsp[first].status == STATUS_OK &&
               seq_rsp[first].pa == (pa_new | 48'h18)) begin
    s2r_first_new++;
  end else begin
    first_ok = s2r_check(first, $sformatf("trial %0d offset %0d: first lookup, accepted under R0",
                                          trial, offset), x + 48'h18, pa_old, pa_new, "R0", "R1");
    if (!first_ok) s2r_first_wrong++;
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
  if (early) variant = " with lookups at inv_done";
  if (!first_ok) first_text = "wrong";
  if (s2r_commit_first == 0 || s2r_commit_last >= s2r_inv_accept) begin
    s2r_fail($sformatf("trial %0d offset %0d: the commits did not precede the command", trial, offset));
    s2r_stimulus_errors++;
  end
  if (wrong > 0 || !first_ok) s2r_bad_points.push_back(early ? $sformatf("%0de", offset) :
                                                                 $sformatf("%0d", offset));
  s2r_wrong_lookups += wrong;
  $display("s2_root_move: trial %0d offset %0d%s: commits %0d and %0d, command accepted %0d, done %0d, first read %0d, first answer %0d (%s) after %0d reads, start word read %0d before and %0d after the command, %0d reads of the R0 root after inv_done (last at %0d), %s, %0d of %0d lookups with R1 wrong",
           trial, offset, variant,
           s2r_commit_first - s2r_accept, s2r_commit_last - s2r_accept,
           s2r_inv_accept - s2r_accept, s2r_inv_done - s2r_accept,
           s2r_first_read == 0 ? -1 : s2r_first_read - s2r_accept, answer,
           first_text, s2r_reads, s2r_starts_before, s2r_starts_after,
           s2r_old_after_done, s2r_last_old_read - s2r_accept, kind, wrong,
           early_seq.size() + late_seq.size());
endtask

static task automatic test_s2_root_move();
  int first_offset, last_offset, step, latency, walk_time;
  int answer;
  bit quiesced = $test$plusargs("quiesced");
  int trial = 0;
  bit [47:0] ipa_base = new_ipa_chunk();
  bit [47:0] pa_base = new_pa_chunk();
  if (!$value$plusargs("first_offset=%d", first_offset)) first_offset = -1;
  if (!$value$plusargs("last_offset=%d", last_offset)) last_offset = -1;
  if (!$value$plusargs("step=%d", step)) step = 8;
  if (!$value$plusargs("latency=%d", latency)) latency = 30;

  // Tables without A, D or AF updates, memory without back-pressure
  build.table_a = 1;
  build.table_af = 1;
  u_mem.fixed_latency = latency;
  u_mem.ready_percent = 100;
  s2r_port = 1;
  s2r_inv_core = (NUM_CORES > 1) ? 1 : 0;
  s2r_clear = $test$plusargs("clear_old_root");
  s2r_quiesced = quiesced;
  s2r_on = 1;
  fork
    s2r_monitor();
  join_none

  // Time a lone cold walk
  s2r_trial(trial, -1, 0, ipa_base, pa_base, walk_time);
  $display("s2_root_move: %0d-cycle reads, lone cold nested walk: first read %0d cycles after acceptance, answer after %0d, %0d reads",
           latency, s2r_first_read - s2r_accept, walk_time, s2r_reads);
  if (s2r_reads != 24)
    fail($sformatf("lone cold nested walk made %0d reads, not 24", s2r_reads));

  // Move the root only after the first answer when the run keeps the rule of Contexts
  if (first_offset < 0) first_offset = quiesced ? walk_time + 1 : 0;
  if (last_offset < 0) last_offset = quiesced ? walk_time + 129 : walk_time + 16;

  // Sweep the commit and the command over the walk, with and without lookups at inv_done
  $display("s2_root_move: commit and INV_S2_VMID from %0d to %0d cycles after acceptance, every %0d cycles",
           first_offset, last_offset, step);
  for (int offset = first_offset; offset <= last_offset; offset += step)
    for (int early = 0; early < 2; early++) begin
      trial++;
      s2r_trial(trial, offset, early[0], ipa_base, pa_base, answer);
    end
  s2r_on = 0;
  u_mem.fixed_latency = 0;
  u_mem.ready_percent = 70;

  $display("s2_root_move: %0d trials: command before the first read %0d, restarted walk %0d, in flight without a new start read %0d, after the first answer %0d; R0 root read after inv_done in %0d",
           s2r_trials, s2r_before_read, s2r_restarted, s2r_unrestarted, s2r_after_answer,
           s2r_old_after);
  $display("s2_root_move: %0d lookups with R1 returned another answer than the R1 frame, the first lookup under R0 another answer than the R0 frame in %0d trials, %0d stimulus errors",
           s2r_wrong_lookups, s2r_first_wrong, s2r_stimulus_errors);
  if (s2r_clear)
    $display("s2_root_move: old root cleared before the command; the first lookup ended with a fault in %0d trials and with the R1 frame in %0d",
             s2r_first_fault, s2r_first_new);
  if (s2r_bad_points.size() > 0) begin
    string text = "";
    foreach (s2r_bad_points[k]) text = {text, " ", s2r_bad_points[k]};
    $display("s2_root_move: %0d of %0d trials with a wrong answer, at offsets (e: with lookups at inv_done)%s",
             s2r_bad_points.size(), s2r_trials, text);
  end
  if (quiesced) begin
    if (s2r_trials == 0 || s2r_after_answer != s2r_trials)
      fail($sformatf("%0d of %0d trials moved the root after the first answer, so not every trial kept the rule",
                     s2r_after_answer, s2r_trials));
  end else if (s2r_restarted == 0) begin
    fail("no trial restarted the first walk, so the race was not reached");
  end
endtask
