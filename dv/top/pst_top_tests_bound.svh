// Answer-time, memory-stall and error-count tests

// Every lookup port missing on faulting and slow pages, every MSHR busy
static task automatic test_bound_stress();
  ctx_t n = make_nested(140, 1);
  bit [47:0] ok_pages[$];
  bit [47:0] bad_pages[$];
  int early[$];
  int cycles;
  int issued = 0;
  int slow = 0;
  int limit;
  longint start;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 12000;
  if (!$value$plusargs("walk_limit=%d", limit)) limit = 1000;
  build.table_a  = 1;
  build.table_af = 1;

  // Build eight 2 MiB blocks, even pages mapped and odd pages not present
  for (int t = 0; t < 8; t++) begin
    bit [47:0] base = region(60 + t / 2) + 48'(t % 2) * 48'h20_0000;
    bit [47:0] ipa = new_ipa_chunk();
    bit [47:0] pa = new_pa_chunk();
    for (int i = 0; i < 512; i++) begin
      bit [47:0] va = base + 48'(i) * 48'h1000;
      if (i % 2 == 1) begin
        bad_pages.push_back(va);
        continue;
      end
      map_va(n, va, ipa + 48'(i) * 48'h1000, pa + 48'(i) * 48'h1000, SIZE_4K, SIZE_4K, build.gattr(
             1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
      ok_pages.push_back(va);
    end
  end
  ok_pages.shuffle();

  // Slow down the guest leaf read of every fourth mapped page
  foreach (ok_pages[k])
    if (k % 4 == 0) begin
      bit [47:0] leaf = guest_leaf_addr(n, ok_pages[k], 3);
      mem.stall[leaf[47:3]] = 100;
      slow++;
    end
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);

  // A short walk limit makes the bound short, and walks that reach it end with TIMEOUT
  reg_write(REG_WALK_TIMEOUT, limit);
  model.allow_timeout = 1;
  u_mem.fixed_latency = 60;
  u_mem.ready_percent = 50;
  $display("bound_stress: %0d mapped pages (%0d slow), %0d faulting pages, %0d cycles of misses, walk limit %0d",
           ok_pages.size(), slow, bad_pages.size(), cycles, limit);
  $display("bound_stress: bound %0d cycles for a fetch lookup, %0d for a data lookup, T_L2 %0d",
           bound_allowed(limit, 0, 1, 0), bound_allowed(limit, 0, 0, 0), bound_t_l2(limit, 0));

  // Start a few lookups ahead of the flood
  for (int c = 0; c < NUM_CORES; c++) early.push_back(issue(3 * c + 1, ok_pages.pop_front(), 0, 0));
  repeat (4) @(posedge clk);

  // Keep every port missing until the window closes
  start = cycle;
  while (cycle - start < cycles) begin
    for (int p = 0; p < NUM_PORTS; p++)
    while (lk_q[p].size() < 3) begin
      bit [47:0] va;
      if ($urandom % 2 == 0 && ok_pages.size() > 0) va = ok_pages.pop_front();
      else va = bad_pages[$urandom%bad_pages.size()];
      void'(issue(p, va + 48'(($urandom % 512) * 8), 0, 0));
      issued++;
    end
    @(posedge clk);
  end
  $display("bound_stress: %0d lookups issued, draining", issued);
  wait_idle(400000);
  foreach (early[k])
    if (seq_latency.exists(early[k]))
      $display("bound_stress: early lookup on core %0d answered after %0d cycles", k,
               seq_latency[early[k]]);
  $display("PERF bound_worst_answer %0d cycles (port %0d, va %h)", bound_worst, bound_worst_port,
           bound_worst_va);
  $display("bound_stress: %0d timeout errors", error_count_by_cause[CAUSE_TIMEOUT]);
  mem.stall.delete();
  model.allow_timeout = 0;
  u_mem.fixed_latency = 0;
  u_mem.ready_percent = 70;
  reg_write(REG_WALK_TIMEOUT, RESET_WALK_TIMEOUT);
endtask

// Address channels of the memory port stalled past the walk timeout
static bit [47:0] stall_leaf;
static bit stall_watch;
static bit stall_armed;

// Check that a held AR or AW keeps its valid and payload until accepted
static task automatic watch_addr_channels();
  bit ar_wait = 0, aw_wait = 0;
  bit [47:0] ar_addr, aw_addr;
  bit [3:0] ar_id, aw_id;
  while (stall_watch) begin
    @(posedge clk);
    if (ar_wait && (!m_axi_arvalid || m_axi_araddr != ar_addr || m_axi_arid != ar_id))
      fail($sformatf("AR %h id %0d withdrawn or changed before ARREADY", ar_addr, ar_id));
    if (aw_wait && (!m_axi_awvalid || m_axi_awaddr != aw_addr || m_axi_awid != aw_id))
      fail($sformatf("AW %h id %0d withdrawn or changed before AWREADY", aw_addr, aw_id));
    ar_wait = m_axi_arvalid && !m_axi_arready;
    aw_wait = m_axi_awvalid && !m_axi_awready;
    ar_addr = m_axi_araddr;
    ar_id = m_axi_arid;
    aw_addr = m_axi_awaddr;
    aw_id = m_axi_awid;

    // Close the address channels once the chosen exclusive read is out
    if (stall_armed && m_axi_arvalid && m_axi_arready && m_axi_arlock && m_axi_araddr == stall_leaf)
    begin
      u_mem.addr_hold = 1;
      stall_armed = 0;
    end
  end
endtask

// Wait for a lookup up to a cycle count, without failing
static task automatic wait_seq_until(int seq, longint last_cycle);
  while (!seq_done.exists(seq) && cycle < last_cycle) @(posedge clk);
endtask

static function automatic void expect_timeout(int seq, int limit, int slack, string what);
  expect_rsp(seq, STATUS_ERROR, CAUSE_TIMEOUT, what);
  if (seq_latency.exists(seq) && (seq_latency[seq] < limit || seq_latency[seq] > limit + slack))
    fail($sformatf("%s: timeout error after %0d cycles, limit %0d", what, seq_latency[seq], limit));
endfunction

static task automatic drain_memory(int limit = 20000);
  int n = 0;
  while (u_mem.pending() > 0 || u_mem.outstanding > 0 || m_axi_arvalid || m_axi_awvalid) begin
    @(posedge clk);
    if (++n > limit) begin
      fail("memory transfers still outstanding after the stall was released");
      return;
    end
  end
  repeat (200) @(posedge clk);
endtask

static task automatic test_axi_stall();
  ctx_t n = make_nested(141, 1);
  bit [47:0] va[8];
  bit [47:0] upd_va;
  bit [47:0] other[$];
  int s[8];
  int su;
  // Keep the limit above a cold nested walk (24 reads, about 1,650 cycles at 60-cycle
  // memory), because every walk here starts with cold walk caches
  int limit = 3000;
  int slack = 200;
  longint held;
  bit [31:0] v;
  int walks = (NUM_CORES < 8) ? NUM_CORES : 8;
  build.table_a  = 1;
  build.table_af = 1;
  for (int k = 0; k < 8; k++) begin
    va[k] = region(70 + k) + 48'h3000;
    map_va(n, va[k], new_ipa_chunk() + 48'h5000, new_pa_chunk() + 48'h9000, SIZE_4K, SIZE_4K,
           build.gattr(1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  end
  upd_va = region(78) + 48'h4000;
  map_va(n, upd_va, new_ipa_chunk() + 48'h4000, new_pa_chunk() + 48'h4000, SIZE_4K, SIZE_4K,
         build.gattr(1, 1, 0, 0, 0, 0, 0, 0), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  for (int p = 0; p < NUM_PORTS; p++) begin
    other.push_back(region(79) + 48'(p) * 48'h1000);
    map_va(n, other[p], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
           1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  end
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  clear_ras();
  reg_write(REG_WALK_TIMEOUT, limit);
  u_mem.fixed_latency = 60;
  u_mem.ready_percent = 100;
  model.allow_timeout = 1;
  stall_watch = 1;
  stall_armed = 0;
  fork
    watch_addr_channels();
  join_none

  // Hold both address channels and start one walk per core
  $display("axi_stall: ARREADY and AWREADY low for %0d cycles, walk timeout %0d", 2 * limit + 500,
           limit);
  u_mem.addr_hold = 1;
  repeat (4) @(posedge clk);
  held = cycle;
  for (int k = 0; k < walks; k++) s[k] = issue(3 * k + 1, va[k], 0, 0);
  for (int k = 0; k < walks; k++) wait_seq_until(s[k], held + 2 * limit + 500);
  while (cycle < held + 2 * limit + 500) @(posedge clk);
  for (int k = 0; k < walks; k++)
    if (!seq_done.exists(s[k]))
      fail($sformatf("walk %0d: no answer %0d cycles into the stall, timeout %0d", k,
                     cycle - held, limit));
    else expect_timeout(s[k], limit, slack, $sformatf("walk %0d behind the held AR", k));

  // Release, let the late transfers finish, and check that nothing answers twice
  $display("axi_stall: address channels released, %0d reads so far", u_mem.reads);
  u_mem.addr_hold = 0;
  drain_memory();
  for (int k = 0; k < walks; k++) wait_seq(s[k]);
  reg_read(12'(ras_count_addr(RAS_TIMEOUT)), v);
  if (v != walks) fail($sformatf("COUNT4 is %0d after %0d walk timeouts", v, walks));
  reg_read(REG_IRQ_STATUS, v);
  if (!v[RAS_TIMEOUT]) fail("IRQ_STATUS bit 4 not set after walk timeouts");
  reg_read(REG_ERRLOG_INFO, v);
  if (!v[0] || v[6:4] != RAS_TIMEOUT) fail($sformatf("error log %h does not hold a timeout", v));

  // Hold the address channels again once an exclusive read is out, so the write waits
  $display("axi_stall: AWREADY low behind an exclusive read");
  stall_leaf = guest_leaf_addr(n, upd_va, 3);
  stall_armed = 1;
  su = issue(1, upd_va, 0, 0);
  held = cycle;
  while (stall_armed && cycle < held + 4 * limit) @(posedge clk);
  if (stall_armed) fail("the exclusive read of the guest leaf was never issued");
  held = cycle;
  while (cycle < held + 2 * limit) @(posedge clk);
  if (!seq_done.exists(su))
    fail($sformatf("update walk: no answer %0d cycles into the stall, timeout %0d", 2 * limit, limit));
  else expect_timeout(su, limit, slack, "walk behind the held AW");
  u_mem.addr_hold = 0;
  drain_memory();
  wait_seq(su);
  if (mem.writes_to(stall_leaf) > 1)
    fail($sformatf("%0d exclusive writes to the guest leaf of the timed-out walk",
                   mem.writes_to(stall_leaf)));
  model.allow_timeout = 0;
  stall_watch = 0;

  // Same context again, then every port
  $display("axi_stall: walks after the stall on the same context and every port");
  for (int k = 0; k < walks; k++) s[k] = issue(3 * k + 1, va[k], 0, 0);
  su = issue(1, upd_va, 0, 0);
  for (int k = 0; k < walks; k++) begin
    wait_seq(s[k]);
    expect_rsp(s[k], STATUS_OK, CAUSE_NONE, $sformatf("walk %0d after the stall", k));
  end
  wait_seq(su);
  expect_rsp(su, STATUS_OK, CAUSE_NONE, "update walk after the stall");
  foreach (other[p]) expect_ok(p, other[p], 0, 0, $sformatf("port %0d after the stall", p));
  reg_read(12'(ras_count_addr(RAS_TIMEOUT)), v);
  if (v != walks + 1) fail($sformatf("COUNT4 is %0d, expected %0d", v, walks + 1));
  u_mem.fixed_latency = 0;
  u_mem.ready_percent = 70;
  reg_write(REG_WALK_TIMEOUT, RESET_WALK_TIMEOUT);
endtask

// Flip one bit in every copy of one page in one kind of array, and return the copies
// flipped. Each L1 page of the test is held by one TLB only.
static task automatic flip_entry(int kind, bit [35:0] page, bit [15:0] vmid, output int flipped);
  int start_count = entry_flipped;
  @(posedge clk);
  entry_kind = kind;
  entry_page = page;
  entry_vmid = vmid;
  entry_req = 1;
  @(negedge clk);
  @(posedge clk);
  entry_req = 0;
  flipped = entry_flipped - start_count;
endtask

static task automatic read_count(int class_index, output int value);
  bit [31:0] v;
  reg_read(12'(ras_count_addr(class_index)), v);
  value = v;
endtask

static task automatic expect_count(int class_index, int expected, string what);
  int v;
  repeat (4) @(posedge clk);
  read_count(class_index, v);
  if (v != expected) fail($sformatf("%s: COUNT%0d is %0d, expected %0d", what, class_index, v, expected));
  else $display("ras_count: %s, COUNT%0d = %0d", what, class_index, v);
endtask

// Cycles from a lookup's acceptance to the IRQ_STATUS set of the L1 parity
// errors it finds, measured on err_irq
static int count_event_delay;

// Cycles of the access phases of the next APB write and read of one address
static longint apb_write_cycle;
static longint apb_read_cycle;

static task automatic watch_apb(bit [11:0] addr, bit write);
  longint at = -1;
  while (at < 0) begin
    @(negedge clk);
    if (apb_psel && apb_penable && apb_pready && apb_pwrite == write && apb_paddr == addr)
      at = cycle + 1;
  end
  if (write) apb_write_cycle = at;
  else apb_read_cycle = at;
endtask

// Map one page for the error-count test
static bit [47:0] count_ipa;

static function automatic bit [47:0] count_page(ctx_t c, int block, int k);
  bit [47:0] va = region(90 + block) + 48'(k) * 48'h1000;
  count_ipa = new_ipa_chunk() + 48'(k) * 48'h1000;
  map_va(c, va, count_ipa, new_pa_chunk() + 48'(k) * 48'h1000, SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  return va;
endfunction

static task automatic test_ras_count();
  ctx_t n = make_nested(142, 1);
  bit [47:0] hit[NUM_CORES];
  bit [47:0] l1_pages[NUM_CORES][9];
  bit [47:0] l2_pages[10];
  bit [47:0] nt_pages[4];
  bit [47:0] nt_ipa[4];
  bit [47:0] burst_pages[NUM_CORES][4];
  int seqs[$];
  int flipped, total, expected, v;
  string groups[$];
  int group_first[$];
  int group_size[$];
  build.table_a  = 1;
  build.table_af = 1;
  for (int c = 0; c < NUM_CORES; c++) begin
    hit[c] = count_page(n, 0, 64 * c);
    for (int j = 0; j < 9; j++) l1_pages[c][j] = count_page(n, 0, 64 * c + 1 + j);
    for (int j = 0; j < 4; j++) burst_pages[c][j] = count_page(n, 0, 64 * c + 16 + j);
  end
  for (int k = 0; k < 10; k++) l2_pages[k] = count_page(n, 1, 128 * k);
  for (int k = 0; k < 4; k++) begin
    nt_pages[k] = count_page(n, 2 + k, 7);
    nt_ipa[k] = count_ipa;
  end
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  clear_ras();
  reg_write(REG_CTRL, 0);

  // Fill every ITLB and DTLB
  $display("ras_count: filling the L1s");
  for (int c = 0; c < NUM_CORES; c++) begin
    seqs.push_back(issue(3 * c, hit[c], 0, 0));
    seqs.push_back(issue(3 * c + 1, hit[c], 0, 0));
    for (int j = 0; j < 9; j++)
      if (j >= 4 && j < 8) seqs.push_back(issue(3 * c, l1_pages[c][j], 0, 0));
      else seqs.push_back(issue(3 * c + 1 + j % 2, l1_pages[c][j], 0, 0));
  end
  foreach (seqs[i]) wait_seq(seqs[i]);
  wait_idle();

  // Several corrupt entries in every TLB, all found in one cycle
  total = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int j = 0; j < 1 + c % 4; j++) begin
      flip_entry(FLIP_L1, l1_pages[c][j][47:12], n.vmid, flipped);
      if (flipped != 1) fail($sformatf("core %0d DTLB: %0d copies of page %h flipped, expected 1",
                                       c, flipped, l1_pages[c][j]));
      total += flipped;
    end
    for (int j = 0; j < 2 + c % 3; j++) begin
      flip_entry(FLIP_L1, l1_pages[c][4+j][47:12], n.vmid, flipped);
      if (flipped != 1) fail($sformatf("core %0d ITLB: %0d copies of page %h flipped, expected 1",
                                       c, flipped, l1_pages[c][4+j]));
      total += flipped;
    end
  end
  $display("ras_count: %0d L1 entries flipped, one hit per TLB in one cycle", total);
  seqs.delete();
  @(negedge clk);
  for (int c = 0; c < NUM_CORES; c++) begin
    seqs.push_back(issue(3 * c, hit[c], 0, 0));
    seqs.push_back(issue(3 * c + 1, hit[c], 0, 0));
  end
  foreach (seqs[i]) wait_seq(seqs[i]);
  foreach (seqs[i]) expect_rsp(seqs[i], STATUS_OK, CAUSE_NONE, "hit beside corrupt entries");
  expect_count(RAS_L1_PARITY, total, "L1 entries found together");
  reg_write(12'(ras_count_addr(RAS_L1_PARITY)), 0);

  // Several corrupt L2 entries in one set, found by one read
  $display("ras_count: filling ten L2 entries of one set index");
  seqs.delete();
  foreach (l2_pages[k]) seqs.push_back(issue(1, l2_pages[k], 0, 0));
  foreach (seqs[i]) wait_seq(seqs[i]);
  total = 0;
  foreach (l2_pages[k]) begin
    int found = -1;
    flip_entry(FLIP_L2, l2_pages[k][47:12], n.vmid, flipped);
    if (flipped == 0) continue;
    total += flipped;
    foreach (groups[g]) if (groups[g] == $sformatf("%s/%0d", entry_where, entry_set)) found = g;
    if (found < 0) begin
      groups.push_back($sformatf("%s/%0d", entry_where, entry_set));
      group_first.push_back(k);
      group_size.push_back(flipped);
    end else group_size[found] += flipped;
  end
  if (total == 0) fail("no L2 entry of the ten pages was found to flip");
  expected = 0;
  foreach (groups[g]) begin
    int s = issue(3 * (NUM_CORES > 1 ? 1 : 0) + 1, l2_pages[group_first[g]], 0, 0);
    wait_seq(s);
    expect_rsp(s, STATUS_OK, CAUSE_NONE, "L2 read of a corrupt set");
    expected += group_size[g];
    expect_count(RAS_L2_PARITY, expected, $sformatf("%0d corrupt L2 entries in %s", group_size[g],
                                                    groups[g]));
  end
  reg_write(12'(ras_count_addr(RAS_L2_PARITY)), 0);

  // One corrupt nested-TLB entry for each of four final IPAs, walked again
  $display("ras_count: nested TLB entries of four final IPAs");
  seqs.delete();
  foreach (nt_pages[k]) seqs.push_back(issue(1, nt_pages[k], 0, 0));
  foreach (seqs[i]) wait_seq(seqs[i]);
  foreach (nt_pages[k]) invalidate(0, INV_GUEST_VA, nt_pages[k], n.pcid, n.vmid);
  total = 0;
  foreach (nt_ipa[k]) begin
    flip_entry(FLIP_PWC, nt_ipa[k][47:12], n.vmid, flipped);
    if (flipped != 1)
      fail($sformatf("%0d nested TLB entries hold IPA page %h, expected 1", flipped, nt_ipa[k]));
    total += flipped;
  end
  seqs.delete();
  foreach (nt_pages[k]) seqs.push_back(issue(3 * (NUM_CORES > 2 ? 2 : 0) + 1, nt_pages[k], 0, 0));
  foreach (seqs[i]) wait_seq(seqs[i]);
  foreach (seqs[i]) expect_rsp(seqs[i], STATUS_OK, CAUSE_NONE, "walk past a corrupt nested TLB entry");
  expect_count(RAS_PWC_PARITY, total, "nested TLB entries found by four walks");

  // A counter clear in the middle of detections on consecutive cycles
  $display("ras_count: COUNT0 cleared during a burst of L1 detections");
  seqs.delete();
  for (int c = 0; c < NUM_CORES; c++)
    for (int j = 0; j < 4; j++) seqs.push_back(issue(3 * c + 1, burst_pages[c][j], 0, 0));
  foreach (seqs[i]) wait_seq(seqs[i]);
  wait_idle();
  measure_l1_delay(hit[0], l1_pages[0][8], n.vmid);
  reg_write(12'(ras_count_addr(RAS_L1_PARITY)), 0);
  total = 0;
  for (int c = 0; c < NUM_CORES; c++)
    for (int j = 0; j < 4; j++) begin
      flip_entry(FLIP_L1, burst_pages[c][j][47:12], n.vmid, flipped);
      if (flipped != 1) fail($sformatf("core %0d DTLB: %0d copies of page %h flipped, expected 1",
                                       c, flipped, burst_pages[c][j]));
      total += flipped;
    end
  count_burst(hit, total);
  reg_write(REG_CTRL, 1);
endtask

// Measure when the errors found by an L1 hit set IRQ_STATUS, from err_irq,
// which follows the status one cycle later
static task automatic measure_l1_delay(bit [47:0] hit, bit [47:0] page, bit [15:0] vmid);
  int s, flipped;
  longint rise = -1;
  reg_write(REG_IRQ_ENABLE, 1);
  reg_write(REG_IRQ_STATUS, 32'hFF);
  repeat (4) @(posedge clk);
  if (err_irq) fail("err_irq high with IRQ_STATUS cleared");
  flip_entry(FLIP_L1, page[47:12], vmid, flipped);
  if (flipped != 1)
    fail($sformatf("core 0 DTLB: %0d copies of page %h flipped, expected 1", flipped, page));
  s = issue(1, hit, 0, 0);
  while (rise < 0 && cycle < seq_accept_or_now(s) + 64) begin
    @(negedge clk);
    if (err_irq) rise = cycle + 1;
  end
  wait_seq(s);
  if (rise < 0) begin
    fail("err_irq never rose after an L1 parity error");
    count_event_delay = 0;
  end else begin
    count_event_delay = int'(rise - 1 - seq_accept[s]);
    $display("ras_count: L1 errors set IRQ_STATUS %0d cycles after the lookup is accepted",
             count_event_delay);
  end
  reg_write(REG_IRQ_STATUS, 32'hFF);
  reg_write(REG_IRQ_ENABLE, 0);
endtask

static function automatic longint seq_accept_or_now(int s);
  return seq_accept.exists(s) ? seq_accept[s] : cycle;
endfunction

// Detections by one lookup per core on consecutive cycles, with a clear and a
// read of COUNT0 between them
static task automatic count_burst(bit [47:0] hit[NUM_CORES], int total);
  int seqs[NUM_CORES];
  bit [31:0] mid;
  longint clear_at, read_at;
  int expect_mid = 0, expect_end = 0, early = 0, late = 0, v;
  @(posedge clk);
  fork
    watch_apb(12'(ras_count_addr(RAS_L1_PARITY)), 1);
    watch_apb(12'(ras_count_addr(RAS_L1_PARITY)), 0);
    begin
      repeat (NUM_CORES / 2) @(posedge clk);
      reg_write(12'(ras_count_addr(RAS_L1_PARITY)), 0);
      reg_read(12'(ras_count_addr(RAS_L1_PARITY)), mid);
    end
    begin
      for (int c = 0; c < NUM_CORES; c++) begin
        seqs[c] = issue(3 * c + 1, hit[c], 0, 0);
        @(posedge clk);
      end
    end
  join
  clear_at = apb_write_cycle;
  read_at = apb_read_cycle;
  for (int c = 0; c < NUM_CORES; c++) begin
    wait_seq(seqs[c]);
    expect_rsp(seqs[c], STATUS_OK, CAUSE_NONE, "hit during the burst");
  end
  repeat (4) @(posedge clk);
  read_count(RAS_L1_PARITY, v);

  // A read counts the errors whose status was set before its access phase,
  // and a clear subtracts what a read in its access phase would return
  for (int c = 0; c < NUM_CORES; c++) begin
    longint at = seq_accept[seqs[c]] + count_event_delay;
    $display("ras_count: core %0d finds %0d corrupt entries, status set in cycle %0d", c,
             total / NUM_CORES, at);
    if (at < clear_at) early++;
    else begin
      late++;
      expect_end += total / NUM_CORES;
      if (at < read_at) expect_mid += total / NUM_CORES;
    end
  end
  $display("ras_count: clear written in cycle %0d, read in cycle %0d", clear_at, read_at);
  if (early == 0 || late == 0) fail("the counter clear did not fall inside the burst");
  if (mid != expect_mid)
    fail($sformatf("COUNT0 read in cycle %0d is %0d, expected %0d", read_at, mid, expect_mid));
  if (v != expect_end)
    fail($sformatf("COUNT0 after the burst is %0d, expected %0d", v, expect_end));
  else $display("ras_count: COUNT0 after the burst = %0d, %0d mid-burst", v, mid);
endtask

// Shootdowns from another core around a context switch
static longint switch_inv_cycle;

static task automatic watch_inv(int core);
  longint at = -1;
  while (at < 0) begin
    @(negedge clk);
    if (inv_req_valid[core] && inv_req_ready[core]) at = cycle + 1;
  end
  switch_inv_cycle = at;
endtask

// Point one page of a nested context at a new IPA and PA, and return the PA
static function automatic bit [47:0] switch_remap(ctx_t c, bit [47:0] va);
  bit [47:0] ipa = new_ipa_chunk() + 48'h6000;
  bit [47:0] pa = new_pa_chunk() + 48'h9000;
  map_s2(c, ipa, pa, SIZE_4K, build.hattr());
  build.guest_map(1, c.s2root, c.groot, va, ipa, SIZE_4K, build.gattr());
  return pa;
endfunction

static task automatic test_sdn_ctx_switch();
  ctx_t a = make_nested(150, 3);
  ctx_t b = make_nested(150, 4, a.s2root);
  ctx_t cur = a;
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  int rounds;
  int ahead = 0, level = 0, behind = 0;
  bit [3:0] level_cases = 0;
  bit [47:0] va[8];
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 32;
  for (int k = 0; k < 8; k++) begin
    va[k] = region(1 + k) + 48'h5000;
    map_va(a, va[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
           build.hattr());
    map_va(b, va[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
           build.hattr());
  end
  set_ctx(0, a);
  mem.log_edits = 1;
  u_mem.fixed_latency = 30;
  $display("sdn_ctx_switch: %0d switches of core 0 between PCIDs %0d and %0d, shootdowns from core %0d",
           rounds, a.pcid, b.pcid, c1);

  for (int r = 0; r < rounds; r++) begin
    ctx_t next = (cur.pcid == a.pcid) ? b : a;
    int variant = (r / 8) % 4;
    bit into_next = variant >= 2;
    ctx_t edited = into_next ? next : cur;
    bit [3:0] kind = (variant % 2 == 0) ? INV_GUEST_VA : INV_GUEST_PCID;
    int victim = $urandom % 8;
    int delay = r % 8 - 1;
    bit [47:0] new_pa;
    int offset;

    // Warm both contexts' pages on core 0 and the edited one on the other core
    set_ctx(c1, edited);
    foreach (va[k]) void'(issue(1 + k % 2, va[k], 0, 0));
    void'(issue(3 * c1 + 1, va[victim], 0, 0));
    wait_idle();

    // Edit a page, then start lookups on core 0 and on the other core
    @(negedge clk);
    new_pa = switch_remap(edited, va[victim]);
    for (int k = 0; k < 200; k++)
      void'(issue($urandom % 3, va[$urandom % 8] + 48'(($urandom % 512) * 8), $urandom % 2, 0));
    for (int k = 0; k < 40; k++)
      void'(issue(3 * c1 + 1 + k % 2, va[victim] + 48'(k * 8), 0, 0));

    // Shadow writes, then the commit with the shootdown a few cycles either side
    reg_write(core_reg(0, CORE_PCID), {20'd0, next.pcid});
    reg_write(core_reg(0, CORE_GROOT_LO), {next.groot[19:0], 12'd0});
    reg_write(core_reg(0, CORE_GROOT_HI), {16'd0, next.groot[35:20]});
    fork
      watch_apb(core_reg(0, CORE_COMMIT), 1);
      watch_inv(c1);
      begin
        repeat (8) @(posedge clk);
        reg_write(core_reg(0, CORE_COMMIT), 1);
      end
      begin
        repeat (8 + delay) @(posedge clk);
        wait_inv(invalidate_nb(c1, kind, va[victim], edited.pcid, edited.vmid));
      end
    join
    offset = int'(switch_inv_cycle - apb_write_cycle);
    if (offset < 0) ahead++;
    else if (offset == 0) begin
      level++;
      level_cases[variant] = 1;
    end
    else behind++;
    $display("sdn_ctx_switch: round %0d, %s of the %s context accepted %0d cycles from the commit",
             r, kind == INV_GUEST_VA ? "INVLPG" : "PCID flush", into_next ? "incoming" : "outgoing",
             offset);
    cur = next;
    wait_idle();

    // The edited page reads the new mapping on both cores that hold its context
    remap_check(c1, edited, va[victim], new_pa & ~48'hFFF, "other core after the shootdown");
    if (into_next)
      remap_check(0, edited, va[victim], new_pa & ~48'hFFF, "switched core after the shootdown");
  end
  u_mem.fixed_latency = 0;
  $display("sdn_ctx_switch: shootdowns accepted %0d before, %0d in and %0d after the commit cycle",
           ahead, level, behind);
  if (ahead == 0 || behind == 0 || level_cases != 4'hF)
    fail($sformatf("the shootdowns did not fall before, in and after the commit cycle (cases %b in it)",
                   level_cases));
endtask

// One guest leaf read held for 9,000 cycles with the walk timeout off
static task automatic test_slow_read();
  ctx_t n = make_nested(143, 3);
  int hold = 9000;
  bit [47:0] va[2];
  bit [47:0] pa[2];
  int s[2];
  build.table_a  = 1;
  build.table_af = 1;

  // Map a fetch page and a load page, each with its guest leaf read held
  for (int k = 0; k < 2; k++) begin
    va[k] = region(82 + k) + 48'h5000;
    pa[k] = new_pa_chunk() + 48'h7000;
    map_va(n, va[k], new_ipa_chunk() + 48'h7000, pa[k], SIZE_4K, SIZE_4K, build.gattr(
           1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
    mem.stall[guest_leaf_addr(n, va[k], 3)>>3] = hold;
  end
  set_ctx(0, n);
  reg_write(REG_WALK_TIMEOUT, 0);
  $display("slow_read: walk timeout 0, guest leaf reads held for %0d cycles", hold);

  // Start one fetch and one load on core 0
  s[0] = issue(0, va[0] + 48'h40, 0, 0);
  s[1] = issue(1, va[1] + 48'h48, 0, 0);
  for (int k = 0; k < 2; k++) begin
    string what = (k == 0) ? "fetch" : "load";
    bit [47:0] want = pa[k] | 48'((k == 0) ? 'h40 : 'h48);
    wait_seq(s[k], 4 * hold);
    expect_rsp(s[k], STATUS_OK, CAUSE_NONE, {what, " behind the held read"});
    if (!seq_rsp.exists(s[k])) continue;
    $display("PERF slow_read_%s_answer %0d cycles", what, seq_latency[s[k]]);
    if (seq_rsp[s[k]].pa != want)
      fail($sformatf("%s: PA %h, expected %h", what, seq_rsp[s[k]].pa, want));
    if (seq_latency[s[k]] < hold)
      fail($sformatf("%s answered after %0d cycles, before the held read returned", what,
                     seq_latency[s[k]]));
  end
  mem.stall.delete();
  reg_write(REG_WALK_TIMEOUT, RESET_WALK_TIMEOUT);
endtask
