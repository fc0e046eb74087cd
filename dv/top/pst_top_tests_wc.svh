// Walk-cache invalidation sweep

static bit wc_on = 0;
static longint wc_cycle = 0;
static int wc_port = 1;
static int wc_core = 0;
static int wc_stream_port[2];
static longint wc_accept = 0;
static longint wc_answer = 0;
static longint wc_first_read = 0;
static int wc_reads = 0;
static longint wc_inv_valid = 0;
static longint wc_inv_accept = 0;
static longint wc_inv_done = 0;
static int wc_after = 0;
static bit wc_stream_on = 0;

// Time the swept lookup, its reads and the command, all on one cycle count
static task automatic wc_monitor();
  while (wc_on) begin
    @(posedge clk);
    wc_cycle++;
    if (lk_req_valid[wc_port] && lk_req_ready[wc_port] && wc_accept == 0) wc_accept = wc_cycle;
    if (lk_rsp_valid[wc_port] && wc_accept != 0 && wc_answer == 0) wc_answer = wc_cycle;
    if (m_axi_arvalid && m_axi_arready && wc_accept != 0 && wc_answer == 0) begin
      wc_reads++;
      if (wc_first_read == 0) wc_first_read = wc_cycle;
    end
    if (inv_req_valid[wc_core] && wc_inv_valid == 0) wc_inv_valid = wc_cycle;
    if (inv_req_valid[wc_core] && inv_req_ready[wc_core] && wc_inv_accept == 0)
      wc_inv_accept = wc_cycle;
    if (inv_done[wc_core] && wc_inv_done == 0) wc_inv_done = wc_cycle;
    foreach (wc_stream_port[k])
    if (wc_inv_done != 0 && lk_req_valid[wc_stream_port[k]] && lk_req_ready[wc_stream_port[k]])
      wc_after++;
  end
endtask

static function automatic void wc_arm();
  wc_accept = 0;
  wc_answer = 0;
  wc_first_read = 0;
  wc_reads = 0;
  wc_inv_valid = 0;
  wc_inv_accept = 0;
  wc_inv_done = 0;
  wc_after = 0;
endfunction

// Keep the fetch port of core 0 and a data port of the other core looking up
// the swept page, one request at a time per port
static task automatic wc_stream(bit [47:0] va);
  int k = 0;
  while (wc_stream_on) begin
    foreach (wc_stream_port[i])
    if (lk_q[wc_stream_port[i]].size() == 0)
      void'(issue(wc_stream_port[i], va + 48'((16 * k + 8 * i) % 4096), 0, 0));
    k++;
    @(negedge clk);
  end
endtask

// Copy a host table tree, so that one mapping of the copy can differ
static function automatic bit [35:0] wc_copy_host(bit [35:0] root);
  bit [35:0] src[$];
  bit [35:0] dst[$];
  int level[$];
  bit [35:0] top = build.alloc_pa_page();
  src.push_back(root);
  dst.push_back(top);
  level.push_back(0);
  while (src.size() > 0) begin
    bit [35:0] from = src.pop_front();
    bit [35:0] to = dst.pop_front();
    int lv = level.pop_front();
    for (int w = 0; w < 512; w++) begin
      bit [63:0] v = mem.peek({from, 12'h000} + 48'(w * 8));
      if (v == 0) continue;
      if (lv < 3 && v[HD_VALID] && v[HD_TABLE]) begin
        bit [35:0] next = build.alloc_pa_page();
        src.push_back(v[47:12]);
        dst.push_back(next);
        level.push_back(lv + 1);
        v[47:12] = next;
      end
      build.set_word({to, 12'h000} + 48'(w * 8), v, FMT_HOST);
    end
  end
  return top;
endfunction

// Point a stage-2 page descriptor at another page, keeping its attributes
static function automatic void wc_repoint_s2(bit [35:0] root, bit [47:0] ipa, bit [47:0] pa);
  bit [47:0] slot = build.host_slot(root, ipa, 3, 0);
  bit [63:0] v = mem.peek(slot);
  v[47:12] = pa[47:12];
  build.set_word(slot, v, FMT_HOST);
endfunction

// Copy a guest table page to a new host page with one entry replaced
static function automatic bit [47:0] wc_copy_guest_page(bit [47:0] old_pa, bit [8:0] index,
                                                        bit [63:0] entry);
  bit [47:0] new_pa = {build.alloc_pa_page(), 12'h000};
  for (int w = 0; w < 512; w++) begin
    bit [63:0] v = mem.peek(old_pa + 48'(w * 8));
    if (w == index) v = entry;
    if (v != 0) build.set_word(new_pa + 48'(w * 8), v, FMT_GUEST);
  end
  return new_pa;
endfunction

static function automatic string wc_kind_name(int kind);
  case (kind)
    0: return "guest INVLPG";
    1: return "stage-2 by-IPA";
    2: return "stage-2 by-VMID";
    default: return "none";
  endcase
endfunction

// Results of the sweep
static int wc_trials = 0;
static int wc_old[3];
static int wc_new[3];
static int wc_before_read[3];
static int wc_worst_answer = 0;
static int wc_worst_inv = 0;
static int wc_bad_offset[$];

// One trial: warm the walk caches with a neighbour of X, look up X, and
// offset cycles after its acceptance edit the tables and raise the command.
// Kind -1 edits nothing and times a lone warm walk.
static task automatic wc_trial(int kind, int level, int offset, bit [15:0] vmid, bit [47:0] ipa_base,
                               bit [47:0] pa_base, output int first_read, output int answer);
  ctx_t n = make_nested(vmid, 12'h05);
  bit [47:0] w = region(48) + 48'h0000_0012_3000;
  bit [47:0] x = w + 48'h1000;
  bit [47:0] ipa_w = ipa_base + 48'h1000;
  bit [47:0] ipa_x = ipa_base + 48'h2000;
  bit [47:0] ipa_x2 = ipa_base + 48'h3000;
  bit [47:0] pa_w = pa_base;
  bit [47:0] pa_x = pa_base + 48'h1000;
  bit [47:0] pa_x2 = pa_base + 48'h2000;
  bit [47:0] pa_x3 = pa_base + 48'h3000;
  bit [47:0] pa_new;
  bit [47:0] edit_pa;
  bit [63:0] edit_value;
  bit [3:0] inv_kind;
  bit [47:0] inv_addr;
  bit target_table = 0;
  gattr_t g = build.gattr(1, 1, 0, 0, 0, 0, 1, 1);
  hattr_t h = build.hattr(1, 1, 1, 1, 0, MT_WB, 1);
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  int s, inv_seq;
  rsp_t r, exp;
  string what;

  // Build the context on both cores and warm the walk caches
  map_va(n, w, ipa_w, pa_w, SIZE_4K, SIZE_4K, g, h);
  map_va(n, x, ipa_x, pa_x, SIZE_4K, SIZE_4K, g, h);
  map_s2(n, ipa_x2, pa_x2, SIZE_4K, h);
  set_ctx(0, n);
  set_ctx(c1, n);
  expect_ok(1, w, 0, 0, "warm-up lookup of the neighbour");

  // Prepare the edit in unused memory
  pa_new = pa_x;
  if (kind == 0 || kind == 1) begin
    bit [35:0] shadow = build.new_guest_root(1, n.s2root);
    bit [63:0] entry;
    build.guest_map(1, n.s2root, shadow, x, ipa_x2, SIZE_4K, g);
    entry = mem.peek(build.guest_slot(1, n.s2root, shadow, x, level, 0));
    pa_new = pa_x2;
    if (kind == 0) begin
      edit_pa = build.guest_slot(1, n.s2root, n.groot, x, level, 0);
      edit_value = entry;
      inv_kind = INV_GUEST_VA;
      inv_addr = x;
    end else begin
      bit [47:0] table_ipa = build.guest_slot_ipa(1, n.s2root, n.groot, x, level) & ~48'hFFF;
      bit [47:0] old_pa = build.s2_translate(n.s2root, table_ipa) & ~48'hFFF;
      bit [47:0] new_pa = wc_copy_guest_page(old_pa, build.index(x, level), entry);
      edit_pa = build.host_slot(n.s2root, table_ipa, 3, 0);
      edit_value = mem.peek(edit_pa);
      edit_value[47:12] = new_pa[47:12];
      inv_kind = INV_S2_IPA;
      inv_addr = table_ipa;
    end
  end else if (kind == 2) begin
    bit [35:0] copy = wc_copy_host(n.s2root);
    bit [47:0] target;
    target_table = (offset + level) % 2;
    if (target_table) begin
      bit [47:0] table_ipa = build.guest_slot_ipa(1, n.s2root, n.groot, x, 3) & ~48'hFFF;
      bit [47:0] old_pa = build.s2_translate(n.s2root, table_ipa) & ~48'hFFF;
      bit [47:0] new_pa = wc_copy_guest_page(old_pa, build.index(x, 3), build.guest_leaf(
                                             ipa_x2, 3, g));
      wc_repoint_s2(copy, table_ipa, new_pa);
      target = table_ipa;
      pa_new = pa_x2;
    end else begin
      wc_repoint_s2(copy, ipa_x, pa_x3);
      target = ipa_x;
      pa_new = pa_x3;
    end
    edit_pa = build.host_slot(n.s2root, target, level, 0);
    edit_value = mem.peek(build.host_slot(copy, target, level, 0));
    inv_kind = INV_S2_VMID;
    inv_addr = 0;
  end
  wait_idle();
  repeat (8) @(posedge clk);

  // Look up X, then edit and raise the command offset cycles after its acceptance
  wc_arm();
  @(negedge clk);
  s = issue(wc_port, x + 48'h8, 0, 0);
  if (kind >= 0) begin
    repeat (offset) @(negedge clk);
    mem.log_edits = 1;
    build.set_word(edit_pa, edit_value, (kind == 0) ? FMT_GUEST : FMT_HOST);
    mem.log_edits = 0;
    inv_seq = invalidate_nb(c1, inv_kind, inv_addr, n.pcid, n.vmid);
    wc_stream_on = 1;
    fork
      wc_stream(x);
    join_none
    wait_inv(inv_seq);
    repeat (8) @(negedge clk);
    wc_stream_on = 0;
  end
  wait_seq(s);
  wait_idle();
  repeat (4) @(posedge clk);
  first_read = (wc_first_read == 0) ? -1 : int'(wc_first_read - wc_accept);
  answer = int'(wc_answer - wc_accept);
  if (answer > wc_worst_answer) wc_worst_answer = answer;
  r = seq_rsp.exists(s) ? seq_rsp[s] : '{default: 0};
  if (kind < 0) begin
    if (r.status != STATUS_OK || r.pa != (pa_x | 48'h8))
      fail($sformatf("lone warm walk: got %s, expected OK pa=%h", rsp_str(r), pa_x | 48'h8));
    return;
  end

  // Check the swept lookup, the offset and the command
  what = $sformatf("offset %0d, %s, level %0d", offset, wc_kind_name(kind), level);
  if (kind == 2) what = {what, target_table ? " of the guest table page" : " of the final IPA"};
  wc_trials++;
  if (r.status == STATUS_OK && r.pa == (pa_x | 48'h8)) wc_old[kind]++;
  else if (r.status == STATUS_OK && r.pa == (pa_new | 48'h8)) wc_new[kind]++;
  else fail($sformatf("%s: swept lookup got %s, expected the old or the new translation", what,
                      rsp_str(r)));
  if (wc_first_read == 0 || wc_inv_valid <= wc_first_read) wc_before_read[kind]++;
  if (int'(wc_inv_valid - wc_accept) != offset) wc_bad_offset.push_back(offset);
  if (inv_latency[inv_seq] > wc_worst_inv && inv_kind == INV_GUEST_VA)
    wc_worst_inv = inv_latency[inv_seq];
  if (inv_kind == INV_GUEST_VA && inv_latency[inv_seq] > 48)
    fail($sformatf("%s: INVLPG took %0d cycles, target 48", what, inv_latency[inv_seq]));
  $display("wc_inv_sweep: %s: command at %0d (accepted %0d, done %0d), first read %0d, answer %0d %s after %0d reads, %0d lookups after the completion",
           what, wc_inv_valid - wc_accept, wc_inv_accept - wc_accept, wc_inv_done - wc_accept,
           first_read, answer, r.pa == (pa_x | 48'h8) ? "old" : "new", wc_reads, wc_after);

  // Make sure the stimulus gives the intended new translation
  exp = model.expect_now(n, x, ACC_LOAD, 0);
  if (exp.status != STATUS_OK || exp.pa != pa_new)
    fail($sformatf("%s: stimulus error, tables give %s, meant pa=%h", what, rsp_str(exp), pa_new));

  // Every port of both cores must now see the new translation
  for (int p = 0; p < 3 * (c1 + 1); p++) begin
    int t = issue(p, x + 48'h10, 0, 0);
    wait_seq(t);
    r = seq_rsp.exists(t) ? seq_rsp[t] : '{default: 0};
    if (r.status != STATUS_OK || r.pa != (pa_new | 48'h10))
      fail($sformatf("%s: port %0d after the completion got %s, expected OK pa=%h", what, p,
                     rsp_str(r), pa_new | 48'h10));
  end
endtask

static task automatic test_wc_inv_sweep();
  int first_offset, last_offset, latency;
  int first_read, answer;
  int trial = 0;
  bit [47:0] ipa_base = new_ipa_chunk();
  bit [47:0] pa_base = new_pa_chunk();
  longint limit;
  if (!$value$plusargs("first_offset=%d", first_offset)) first_offset = 0;
  if (!$value$plusargs("last_offset=%d", last_offset)) last_offset = 40;
  if (!$value$plusargs("latency=%d", latency)) latency = 4;

  // Tables without A, D or AF updates, memory without back-pressure
  build.table_a = 1;
  build.table_af = 1;
  u_mem.fixed_latency = latency;
  u_mem.ready_percent = 100;
  wc_core = (NUM_CORES > 1) ? 1 : 0;
  wc_stream_port[0] = 0;
  wc_stream_port[1] = 3 * wc_core + 2;
  wc_on = 1;
  fork
    wc_monitor();
  join_none

  // Time a lone warm walk
  wc_trial(-1, 0, 0, 16'h100, ipa_base, pa_base, first_read, answer);
  $display("wc_inv_sweep: %0d-cycle reads, lone warm walk: first read %0d cycles after acceptance, answer after %0d, %0d reads",
           latency, first_read, answer, wc_reads);
  if (wc_reads != 2)
    fail($sformatf("lone walk with warm walk caches made %0d reads, not the guest leaf and the stage-2 leaf",
                   wc_reads));
  if (last_offset < answer) last_offset = answer;

  // Sweep every command type and table level across the walk
  $display("wc_inv_sweep: commands %0d to %0d cycles after the swept lookup's acceptance",
           first_offset, last_offset);
  for (int offset = first_offset; offset <= last_offset; offset++)
    for (int kind = 0; kind < 3; kind++)
      for (int level = 0; level < 4; level++) begin
        trial++;
        wc_trial(kind, level, offset, 16'(16'h100 + trial), ipa_base,
                 pa_base + 48'(trial) * 48'h4000, first_read, answer);
      end
  wc_on = 0;
  u_mem.fixed_latency = 0;
  u_mem.ready_percent = 70;

  limit = bound_allowed(reg_timeout, 1, 0, bound_l1_flips);
  for (int kind = 0; kind < 3; kind++)
    $display("wc_inv_sweep: %s: %0d old and %0d new answers to the swept lookup, %0d commands before its first read",
             wc_kind_name(kind), wc_old[kind], wc_new[kind], wc_before_read[kind]);
  $display("wc_inv_sweep: %0d trials, worst answer %0d cycles (bound %0d), worst INVLPG %0d cycles (target 48)",
           wc_trials, wc_worst_answer, limit, wc_worst_inv);
  if (wc_bad_offset.size() > 0)
    fail($sformatf("the command was not raised at its offset in %0d trials", wc_bad_offset.size()));
  if (wc_worst_answer > limit)
    fail($sformatf("swept lookup answered after %0d cycles, bound %0d", wc_worst_answer, limit));
endtask
