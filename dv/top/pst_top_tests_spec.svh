// Tests of interface rules

static bit spec_watch = 0;
static bit spec_busy = 0;
static int spec_excl_reads[bit [44:0]];
static int spec_excl_resps[bit [44:0]];
static int spec_pairs_seen = 0;
static int spec_hits = 0;
static longint spec_event_cycle = 0;
static longint spec_read_cycle = 0;

localparam int PAIR_IDLE = 0;
localparam int PAIR_READ = 1;
localparam int PAIR_GRANTED = 2;
localparam int PAIR_WRITE = 3;

static function automatic int spec_data_port(int core);
  return 3 * core + 1;
endfunction

// Register helpers
static task automatic spec_expect_reg(bit [11:0] addr, bit [31:0] expected, string what);
  bit [31:0] v;
  reg_read(addr, v);
  if (v != expected)
    fail($sformatf("%s: register %h reads %h, expected %h", what, addr, v, expected));
endtask

static task automatic spec_read_log(output bit [31:0] info, output bit [47:0] addr);
  bit [31:0] lo, hi;
  reg_read(REG_ERRLOG_INFO, info);
  reg_read(REG_ERRLOG_ADDR_LO, lo);
  reg_read(REG_ERRLOG_ADDR_HI, hi);
  addr = {hi[15:0], lo};
endtask

// Compare the error log with one event. A negative core skips the core field.
static task automatic spec_expect_log(int class_index, int source, int core, bit [47:0] addr,
                                      bit [47:0] addr_mask, bit overflow, string what);
  bit [31:0] info;
  bit [47:0] logged;
  spec_read_log(info, logged);
  if (!info[0]) begin
    fail($sformatf("%s: error log not valid (ERRLOG_INFO %h)", what, info));
    return;
  end
  if (info[6:4] != class_index || info[10:8] != source || info[1] != overflow ||
      (core >= 0 && info[14:12] != core))
    fail($sformatf(
         "%s: ERRLOG_INFO %h, expected class %0d source %0d core %0d overflow %0d",
         what,
         info,
         class_index,
         source,
         core,
         overflow
         ));
  if ((logged & addr_mask) != (addr & addr_mask))
    fail($sformatf("%s: logged address %h, expected %h", what, logged, addr & addr_mask));
endtask

static task automatic spec_expect_count(int class_index, int expected, string what);
  bit [31:0] v;
  reg_read(12'(ras_count_addr(class_index)), v);
  if (v != expected)
    fail($sformatf("%s: COUNT%0d is %0d, expected %0d", what, class_index, v, expected));
endtask

// Check err_irq against a register write whose access phase ended at the last edge.
// It must change exactly at the given edge after the access phase.
static task automatic spec_irq_follows(bit level, int expected, string what);
  int edges = 0;
  do begin
    @(posedge clk);
    edges++;
  end while (err_irq != level && edges < 8);
  $display("spec_irq_timing: err_irq %0d seen at edge %0d after the %s", level, edges, what);
  if (err_irq != level) fail($sformatf("%s: err_irq not %0d within 8 cycles", what, level));
  else if (edges != expected)
    fail($sformatf("%s: err_irq reached %0d at edge %0d after the access phase, expected edge %0d",
                   what, level, edges, expected));
endtask

// Result checks
static function automatic void spec_expect_error(int seq, bit [3:0] cause, bit [47:0] va,
                                                 string what);
  rsp_t r;
  expect_rsp(seq, STATUS_ERROR, cause, what);
  if (!seq_rsp.exists(seq)) return;
  r = seq_rsp[seq];
  if (r.fstage != 0 || r.flevel != 0 || r.ftable != 0 || r.ipa != 0 || r.gva != va)
    fail($sformatf("%s: error record %s, expected stage, level, table and IPA 0 and gva %h", what,
                   rsp_str(r), va));
endfunction

static function automatic void spec_expect_pa(int seq, bit [47:0] va, bit [47:0] pa,
                                              bit [1:0] size, string what);
  bit [47:0] want = (pa & ~size_mask(size)) | (va & size_mask(size));
  expect_rsp(seq, STATUS_OK, CAUSE_NONE, what);
  if (seq_rsp.exists(seq) && seq_rsp[seq].status == STATUS_OK &&
      (seq_rsp[seq].pa != want || seq_rsp[seq].size != size))
    fail($sformatf("%s: got %s, expected pa %h size %0d", what, rsp_str(seq_rsp[seq]), want, size));
endfunction

static function automatic int spec_writes(bit [47:0] word, int from, bit [1:0] resp, bit any);
  int n = 0;
  for (int i = from; i < mem.wlog.size(); i++)
    if (mem.wlog[i].addr == word[47:3] && (any || mem.wlog[i].resp == resp)) n++;
  return n;
endfunction

// Exclusive pairs seen on the AXI port, checked against the pair rules
static task automatic spec_watch_pairs();
  int state[16];
  bit [47:0] addr[16];
  for (int i = 0; i < 16; i++) state[i] = PAIR_IDLE;
  while (spec_watch) begin
    @(posedge clk);
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) state[i] = PAIR_IDLE;
      continue;
    end

    // Check the write address before this edge's read response is applied
    if (m_axi_awvalid) begin
      if (state[m_axi_awid] != PAIR_GRANTED)
        fail($sformatf(
             "exclusive write %h on ID %0d without an exclusive read answered EXOKAY on that ID",
             m_axi_awaddr,
             m_axi_awid
             ));
      else if (m_axi_awaddr != addr[m_axi_awid])
        fail($sformatf(
             "exclusive write %h on ID %0d, its exclusive read was to %h",
             m_axi_awaddr,
             m_axi_awid,
             addr[m_axi_awid]
             ));
      if (m_axi_awready) begin
        state[m_axi_awid] = PAIR_WRITE;
        spec_pairs_seen++;
      end
    end

    // Track read responses of exclusive reads
    if (m_axi_rvalid && m_axi_rready && state[m_axi_rid] == PAIR_READ) begin
      bit [44:0] key = addr[m_axi_rid][47:3];
      spec_excl_resps[key] = spec_excl_resps.exists(key) ? spec_excl_resps[key] + 1 : 1;
      state[m_axi_rid] = (m_axi_rresp == AXI_EXOKAY) ? PAIR_GRANTED : PAIR_IDLE;
    end

    // Free the ID at the write response
    if (m_axi_bvalid && m_axi_bready) begin
      if (state[m_axi_bid] != PAIR_WRITE)
        fail($sformatf("write response on ID %0d with no exclusive write open", m_axi_bid));
      state[m_axi_bid] = PAIR_IDLE;
    end

    // Reads must not reuse an ID that a pair holds
    if (m_axi_arvalid && m_axi_arready) begin
      if (state[m_axi_arid] == PAIR_READ || state[m_axi_arid] == PAIR_WRITE)
        fail($sformatf("read %h on ID %0d while an exclusive pair holds it", m_axi_araddr,
                       m_axi_arid));
      if (m_axi_arlock) begin
        bit [44:0] key = m_axi_araddr[47:3];
        spec_excl_reads[key] = spec_excl_reads.exists(key) ? spec_excl_reads[key] + 1 : 1;
        state[m_axi_arid] = PAIR_READ;
        addr[m_axi_arid]  = m_axi_araddr;
      end else state[m_axi_arid] = PAIR_IDLE;
    end
  end
endtask

// Poison the exclusive write of a word once its exclusive read is answered
static task automatic spec_poison_write(bit [47:0] word, bit [1:0] resp);
  bit [3:0] id;
  int n = 0;
  while (!(m_axi_arvalid && m_axi_arready && m_axi_arlock && m_axi_araddr == word)) begin
    @(posedge clk);
    if (++n > 20000) return;
  end
  id = m_axi_arid;
  do @(posedge clk); while (!(m_axi_rvalid && m_axi_rready && m_axi_rid == id) && ++n < 40000);
  mem.xpoison[word[47:3]] = resp;
  spec_hits++;
endtask

// Replace a descriptor when its exclusive read is accepted, before memory answers it
static task automatic spec_edit_on_excl(bit [47:0] word, bit [63:0] value, int format);
  int n = 0;
  do @(posedge clk);
  while (!(m_axi_arvalid && m_axi_arready && m_axi_arlock && m_axi_araddr == word) && ++n < 20000);
  if (n >= 20000) return;
  build.set_word(word, value, format);
  spec_event_cycle = cycle;
endtask

// Make the walk over a word stale while the first read of that word is stalled
static task automatic spec_inv_on_read(bit [47:0] word, int delay, int next_stall, int core,
                                       ctx_t c, bit [47:0] va);
  int n = 0;
  do @(posedge clk);
  while (!(m_axi_arvalid && m_axi_arready && !m_axi_arlock && m_axi_araddr == word) && ++n < 20000);
  if (n >= 20000) return;
  spec_read_cycle = cycle;
  repeat (delay) @(posedge clk);
  mem.stall[word[47:3]] = next_stall;
  void'(invalidate_nb(core, INV_GUEST_VA, va, c.pcid, c.vmid));
  spec_event_cycle = cycle;
endtask

// Reset in mid-traffic returns every register, log, counter and array to reset
static task automatic test_spec_reset();
  ctx_t n = make_nested(60, 2);
  ctx_t h = make_host(7);
  int c1 = NUM_CORES - 1;
  bit [47:0] va[8];
  bit [47:0] ipa[8];
  bit [47:0] pa_new[8];
  bit [47:0] busy_va[16];
  bit [47:0] home = 48'h0000_0000_3000;
  bit [47:0] home_pa = new_pa_chunk();
  bit [31:0] config_value;
  longint release_cycle;
  int s[$];
  int first[$];
  bit [31:0] v;

  // Eight pages, four nested on core 0 and four host on the last core
  mem.log_edits = 1;
  for (int k = 0; k < 8; k++) begin
    va[k]  = region(1 + k) + 48'h0000_0000_7000;
    ipa[k] = new_ipa_chunk() + 48'h7000;
    map_va(k < 4 ? n : h, va[k], ipa[k], new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
           build.hattr());
  end
  for (int k = 0; k < 16; k++) begin
    busy_va[k] = region(20 + k) + 48'h0000_0000_2000;
    map_va(k < 8 ? n : h, busy_va[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K,
           build.gattr(), build.hattr());
  end
  build.host_map(0, home, home_pa, SIZE_4K, build.hattr());
  set_ctx(0, n);
  set_ctx(c1, h);

  // Non-reset values in every writable register
  reg_write(REG_CTRL, 0);
  reg_write(REG_WALK_TIMEOUT, 32'h0000_4321);
  reg_write(REG_RETRY_LIMIT, 32'h07);
  reg_write(REG_SCRUB_INTERVAL, 32'h0077);
  reg_write(REG_IRQ_ENABLE, 32'hFF);

  $display("spec_reset: warm the TLBs and walk caches");
  for (int k = 0; k < 8; k++) begin
    int core = k < 4 ? 0 : c1;
    s.push_back(issue(3 * core, va[k], 0, 0));
    s.push_back(issue(3 * core + 1, va[k], 0, 0));
  end
  foreach (s[i]) wait_seq(s[i]);
  foreach (s[i]) expect_rsp(s[i], STATUS_OK, CAUSE_NONE, "warm-up");
  apb_expect(1, REG_ID, 0, 1);
  repeat (5) @(posedge clk);
  if (!err_irq) fail("err_irq low after an enabled APB error");

  $display("spec_reset: edit the tables without invalidating");
  for (int k = 0; k < 8; k++) begin
    pa_new[k] = new_pa_chunk();
    if (k == 0) map_s2(n, ipa[k], pa_new[k], SIZE_4K, build.hattr());
    else if (k < 4) begin
      if (k % 2 == 1)
        build.set_word(guest_leaf_addr(n, va[k], 2), build.guest_table(
                       build.new_guest_table(1, n.s2root), 0), FMT_GUEST);
      map_va(n, va[k], new_ipa_chunk() + 48'h7000, pa_new[k], SIZE_4K, SIZE_4K, build.gattr(),
             build.hattr());
    end else begin
      if (k % 2 == 1)
        build.set_word(build.host_slot(h.hroot, va[k], 2, 0), build.host_table(
                       build.new_host_root()), FMT_HOST);
      map_va(h, va[k], 0, pa_new[k], SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
    end
  end

  $display("spec_reset: walks, hits and invalidations in flight");
  u_mem.min_latency = 10;
  u_mem.max_latency = 60;
  for (int r = 0; r < 12; r++)
    for (int p = 0; p < NUM_PORTS; p++) begin
      int core = core_of(p);
      if (core == 0) void'(issue(p, busy_va[$urandom % 8], p % 3 == 2, 0));
      else if (core == c1) void'(issue(p, busy_va[8+$urandom%8], p % 3 == 2, 0));
      else void'(issue(p, home + 48'(r * 8), p % 3 == 2, 0));
    end
  for (int c = 0; c < NUM_CORES; c++)
    void'(invalidate_nb(c, INV_GUEST_VA, region(40) + 48'(c) * 48'h1000, 0, 16'd999));
  repeat (40 + $urandom % 40) @(posedge clk);
  if (outstanding == 0) fail("no lookup outstanding when reset was asserted");

  // Start a register write and assert reset in its access phase
  while (apb_lock) @(posedge clk);
  apb_lock = 1;
  @(posedge clk);
  apb_psel <= 1;
  apb_penable <= 0;
  apb_pwrite <= 1;
  apb_paddr <= REG_WALK_TIMEOUT;
  apb_pwdata <= 32'h0000_0100;
  apb_pstrb <= 4'hF;
  apb_pprot <= 3'b001;
  @(posedge clk);
  apb_penable <= 1;
  @(negedge clk);
  rst_n = 0;
  apb_psel = 0;
  apb_penable = 0;
  apb_lock = 0;

  // Every output low while reset is asserted
  for (int k = 0; k < 4; k++) begin
    #1;
    if (lk_req_ready != 0 || lk_rsp_valid != 0 || inv_req_ready != 0 || inv_done != 0 ||
        apb_pready || err_irq)
      fail($sformatf(
           "in reset: lk_req_ready %h lk_rsp_valid %h inv_req_ready %h inv_done %h pready %0d irq %0d",
           lk_req_ready,
           lk_rsp_valid,
           inv_req_ready,
           inv_done,
           apb_pready,
           err_irq
           ));
    if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready || m_axi_bready)
      fail("in reset: an AXI valid or ready is high");
    @(negedge clk);
  end
  u_mem.min_latency = 2;
  u_mem.max_latency = 30;

  // Lookups, commands and an APB setup phase in the first cycle after reset
  rst_n = 1;
  release_cycle = cycle;
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int j = 0; j < 3; j++) first.push_back(issue(3 * c + j, home + 48'(16 * j), j == 2, 0));
    void'(invalidate_nb(c, INV_HOST_ASID, 0, 5, 0));
  end
  while (apb_lock) @(posedge clk);
  apb_lock = 1;
  @(posedge clk);
  apb_psel <= 1;
  apb_penable <= 0;
  apb_pwrite <= 0;
  apb_paddr <= REG_ID;
  apb_pprot <= 3'b001;
  @(posedge clk);
  apb_penable <= 1;
  @(posedge clk);
  if (!apb_pready) fail("APB transfer started in the first cycle after reset took more than two cycles");
  else if (apb_pslverr || apb_prdata != 32'h5053_5401)
    fail($sformatf("first-cycle APB read of ID: data %h PSLVERR %0d", apb_prdata, apb_pslverr));
  apb_psel <= 0;
  apb_penable <= 0;
  apb_lock = 0;
  foreach (first[i]) wait_seq(first[i]);
  foreach (first[i]) begin
    spec_expect_pa(first[i], home + 48'(16 * (i % 3)), home_pa, SIZE_4K,
                   "lookup in the first cycle after reset");
    if (seq_accept.exists(first[i]) && seq_accept[first[i]] != release_cycle + 2)
      fail($sformatf("lookup on port %0d accepted %0d cycles after the first cycle after reset",
                     seq_port[first[i]], seq_accept[first[i]] - release_cycle - 2));
  end
  wait_idle();
  if (first_inv_accept != release_cycle + 2)
    fail($sformatf("invalidation accepted %0d cycles after the first cycle after reset",
                   first_inv_accept - release_cycle - 2));

  $display("spec_reset: every register at its reset value");
  if (err_irq) fail("err_irq high after reset");
  config_value = {8'd0, 8'(NUM_WALKERS), 8'(NUM_SLICES), 8'(NUM_CORES)};
  if (NUM_CORES == 8 && NUM_SLICES == 4 && config_value != 32'h0008_0408)
    fail("CONFIG expectation differs from the full build value");
  if (NUM_CORES == 2 && NUM_SLICES == 2 && config_value != 32'h0008_0202)
    fail("CONFIG expectation differs from the layout build value");
  spec_expect_reg(REG_ID, 32'h5053_5401, "ID after reset");
  spec_expect_reg(REG_CONFIG, config_value, "CONFIG after reset");
  spec_expect_reg(REG_CTRL, 32'h1, "CTRL after reset");
  spec_expect_reg(REG_WALK_TIMEOUT, 32'h1_0000, "WALK_TIMEOUT after reset");
  spec_expect_reg(REG_RETRY_LIMIT, 32'h10, "RETRY_LIMIT after reset");
  spec_expect_reg(REG_SCRUB_INTERVAL, 32'h400, "SCRUB_INTERVAL after reset");
  spec_expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
  spec_expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
  spec_expect_reg(REG_ERRLOG_INFO, 0, "ERRLOG_INFO after reset");
  spec_expect_reg(REG_ERRLOG_ADDR_LO, 0, "ERRLOG_ADDR_LO after reset");
  spec_expect_reg(REG_ERRLOG_ADDR_HI, 0, "ERRLOG_ADDR_HI after reset");
  spec_expect_reg(REG_ERRLOG_CLEAR, 0, "ERRLOG_CLEAR after reset");
  for (int k = 0; k < 8; k++) spec_expect_count(k, 0, "after reset");
  for (int c = 0; c < NUM_CORES; c++)
    for (int off = 0; off <= 'h28; off += 4)
      spec_expect_reg(core_reg(c, 6'(off)), 0, $sformatf("core %0d context after reset", c));

  $display("spec_reset: cached translations are gone");
  set_ctx(0, n);
  set_ctx(c1, h);
  s.delete();
  for (int k = 0; k < 8; k++) begin
    int core = k < 4 ? 0 : c1;
    s.push_back(issue(3 * core, va[k] + 48'h40, 0, 0));
    s.push_back(issue(3 * core + 1, va[k] + 48'h48, 0, 0));
  end
  foreach (s[i]) wait_seq(s[i]);
  foreach (s[i])
    spec_expect_pa(s[i], va[i/2] + (i % 2 ? 48'h48 : 48'h40), pa_new[i/2], SIZE_4K,
                   $sformatf("page %0d after reset", i / 2));
endtask

static function automatic string spec_bus_case(int k);
  case (k)
    0: return "guest leaf exclusive write SLVERR";
    1: return "stage-2 leaf exclusive write DECERR";
    2: return "stage-2 leaf of a guest table page read SLVERR";
    3: return "host leaf exclusive read DECERR";
    4: return "host level-2 descriptor read SLVERR";
    default: return "stage-2-off guest root entry read DECERR";
  endcase
endfunction

// SLVERR and DECERR on exclusive writes, exclusive reads and walk reads in every mode
static task automatic test_spec_bus_errors();
  ctx_t n = make_nested(61, 3);
  ctx_t h = make_host(8);
  ctx_t g = make_s2off(62, 4);
  int c1 = NUM_CORES - 1;
  bit [47:0] va[6];
  bit [47:0] ipa[6];
  bit [47:0] bad[6];
  bit [1:0] resp[6];
  int s;
  for (int k = 0; k < 6; k++) resp[k] = (k % 2 == 0) ? AXI_SLVERR : AXI_DECERR;
  build.table_a  = 1;
  build.table_af = 1;
  for (int k = 0; k < 6; k++) begin
    va[k]  = region(1 + k) + 48'h0000_0000_5000;
    ipa[k] = new_ipa_chunk() + 48'h5000;
  end

  // Nested: guest A pair, stage-2 AF pair, stage-2 leaf of a guest table page
  map_va(n, va[0], ipa[0], new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 0, 0), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  map_va(n, va[1], ipa[1], new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 1, 0), build.hattr(1, 1, 1, 1, 0, MT_WB, 0));
  map_va(n, va[2], ipa[2], new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 1, 0), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  bad[0] = guest_leaf_addr(n, va[0], 3);
  bad[1] = s2_leaf_of(n, ipa[1]);
  bad[2] = s2_leaf_of(n, build.guest_slot_ipa(1, n.s2root, n.groot, va[2], 3));

  // Host native: AF pair, level-2 table descriptor; stage 2 off: root entry
  map_va(h, va[3], 0, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(), build.hattr(
         1, 1, 1, 1, 0, MT_WB, 0));
  map_va(h, va[4], 0, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(), build.hattr(
         1, 1, 1, 1, 0, MT_WB, 1));
  map_va(g, va[5], 0, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(1, 1, 0, 0, 0, 0, 1, 0),
         build.hattr());
  bad[3] = build.host_slot(h.hroot, va[3], 3, 0);
  bad[4] = build.host_slot(h.hroot, va[4], 2, 0);
  bad[5] = guest_leaf_addr(g, va[5], 0);

  set_ctx(0, n);
  set_ctx(c1, h);
  clear_ras();
  reg_write(REG_IRQ_ENABLE, 32'h08);
  model.allow_bus_error = 1;
  for (int k = 0; k < 6; k++) begin
    int core = k < 3 ? 0 : c1;
    $display("spec_bus_errors: %s", spec_bus_case(k));
    if (k == 5) set_ctx(c1, g);
    reg_write(REG_ERRLOG_CLEAR, 1);
    spec_hits = 0;
    case (k)
      0, 1:
      fork
        spec_poison_write(bad[k], resp[k]);
      join_none
      3: mem.xpoison[bad[k][47:3]] = resp[k];
      default: mem.poison[bad[k][47:3]] = resp[k];
    endcase
    begin
      int from = mem.wlog.size();
      s = issue(spec_data_port(core), va[k], 0, 0);
      wait_seq(s);
      spec_expect_error(s, CAUSE_BUS_ERROR, va[k], spec_bus_case(k));
      if (k < 2 && (spec_hits != 1 || spec_writes(bad[k], from, resp[k], 0) != 1))
        fail($sformatf("%s: the exclusive write was not answered with the error", spec_bus_case(k)));
    end
    repeat (10) @(posedge clk);
    if (k == 0 && !err_irq) fail("err_irq low after an enabled poisoned access");
    spec_expect_count(RAS_POISON, k + 1, spec_bus_case(k));
    spec_expect_log(RAS_POISON, RAS_SRC_WALK, -1, bad[k], 48'hFFFF_FFFF_FFFF, 0, spec_bus_case(k));
  end
  if (mem.peek(bad[0]) [GD_A]) fail("guest A set although its exclusive write failed");
  if (mem.peek(bad[1]) [HD_AF]) fail("stage-2 AF set although its exclusive write failed");
  if (mem.peek(bad[3]) [HD_AF]) fail("host AF set although its exclusive read failed");

  $display("spec_bus_errors: clear the errors and walk again");
  mem.poison.delete();
  mem.xpoison.delete();
  model.allow_bus_error = 0;
  expect_ok(spec_data_port(c1), va[5], 0, 0, "stage-2-off page after the error");
  set_ctx(c1, h);
  for (int k = 0; k < 5; k++) expect_ok(spec_data_port(k < 3 ? 0 : c1), va[k], 0, 0, spec_bus_case(k));
  if (!mem.peek(bad[0]) [GD_A]) fail("guest A not set by the walk after the error");
  if (!mem.peek(bad[1]) [HD_AF]) fail("stage-2 AF not set by the walk after the error");
  if (!mem.peek(bad[3]) [HD_AF]) fail("host AF not set by the walk after the error");
  spec_expect_count(RAS_POISON, 6, "after the clean walks");
endtask

// Retry limit counted exactly, refused exclusive reads and the pair rules on the bus
static task automatic test_spec_pairs();
  ctx_t n = make_nested(63, 5);
  int limits[3] = '{0, 1, 3};
  bit [47:0] va;
  bit [47:0] leaf;
  bit [47:0] hot[16];
  int s, from, count5 = 0;
  build.table_a  = 1;
  build.table_af = 1;
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  clear_ras();
  spec_watch = 1;
  fork
    spec_watch_pairs();
  join_none

  foreach (limits[i]) begin
    $display("spec_pairs: RETRY_LIMIT %0d with every exclusive pair lost", limits[i]);
    va = region(1 + i) + 48'h0000_0000_2000;
    map_va(n, va, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
           1, 1, 0, 0, 0, 0, 0, 0), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
    leaf = guest_leaf_addr(n, va, 3);
    reg_write(REG_RETRY_LIMIT, limits[i]);
    reg_write(REG_ERRLOG_CLEAR, 1);
    mem.xbreak[leaf[47:3]] = 100;
    model.allow_retry = 1;
    from = mem.wlog.size();
    s = issue(1, va, 0, 0);
    wait_seq(s);
    spec_expect_error(s, CAUSE_RETRY, va, "every pair lost");
    model.allow_retry = 0;
    mem.xbreak.delete(leaf[47:3]);
    if (spec_writes(leaf, from, AXI_OKAY, 0) != limits[i] + 1 || spec_writes(leaf, from, 0, 1) !=
        limits[i] + 1)
      fail($sformatf("RETRY_LIMIT %0d: %0d exclusive writes (%0d lost), expected %0d, all lost",
                     limits[i], spec_writes(leaf, from, 0, 1), spec_writes(leaf, from, AXI_OKAY, 0),
                     limits[i] + 1));
    if (!spec_excl_reads.exists(leaf[47:3]) || spec_excl_reads[leaf[47:3]] != limits[i] + 1)
      fail($sformatf("RETRY_LIMIT %0d: %0d exclusive reads, expected %0d", limits[i],
                     spec_excl_reads.exists(leaf[47:3]) ? spec_excl_reads[leaf[47:3]] : 0,
                     limits[i] + 1));
    if (mem.peek(leaf) [GD_A]) fail("A set by a lost pair");
    repeat (10) @(posedge clk);
    spec_expect_count(RAS_UPDATE, ++count5, "retries exhausted");
    spec_expect_log(RAS_UPDATE, RAS_SRC_WALK, -1, leaf, 48'hFFFF_FFFF_FFFF, 0, "retries exhausted");
  end

  $display("spec_pairs: RETRY_LIMIT 2 with two pairs lost, then won");
  va = region(5) + 48'h0000_0000_2000;
  map_va(n, va, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 0, 0), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  leaf = guest_leaf_addr(n, va, 3);
  reg_write(REG_RETRY_LIMIT, 2);
  mem.xbreak[leaf[47:3]] = 100;
  from = mem.wlog.size();
  s = issue(1, va, 0, 0);
  while (!(spec_excl_resps.exists(leaf[47:3]) && spec_excl_resps[leaf[47:3]] >= 2) &&
         !seq_done.exists(s))
    @(posedge clk);
  mem.xbreak.delete(leaf[47:3]);
  wait_seq(s);
  expect_rsp(s, STATUS_OK, CAUSE_NONE, "two pairs lost with a limit of 2");
  if (spec_writes(leaf, from, AXI_OKAY, 0) != 2 || spec_writes(leaf, from, AXI_EXOKAY, 0) != 1)
    fail($sformatf("limit 2: %0d lost and %0d won exclusive writes, expected 2 and 1",
                   spec_writes(leaf, from, AXI_OKAY, 0), spec_writes(leaf, from, AXI_EXOKAY, 0)));
  if (!mem.peek(leaf) [GD_A]) fail("A not set by the pair that won");

  $display("spec_pairs: exclusive read answered OKAY");
  va = region(6) + 48'h0000_0000_2000;
  map_va(n, va, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 0, 0), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  leaf = guest_leaf_addr(n, va, 3);
  reg_write(REG_RETRY_LIMIT, 32'h10);
  reg_write(REG_ERRLOG_CLEAR, 1);
  mem.xrefuse[leaf[47:3]] = 1;
  model.allow_no_excl = 1;
  from = mem.wlog.size();
  s = issue(2, va, 0, 0);
  wait_seq(s);
  spec_expect_error(s, CAUSE_NO_EXCL, va, "exclusive read answered OKAY");
  model.allow_no_excl = 0;
  mem.xrefuse.delete(leaf[47:3]);
  if (spec_writes(leaf, from, 0, 1) != 0) fail("exclusive write issued after an OKAY exclusive read");
  if (!spec_excl_reads.exists(leaf[47:3]) || spec_excl_reads[leaf[47:3]] != 1)
    fail("the refused pair did not make exactly one exclusive read");
  repeat (10) @(posedge clk);
  spec_expect_count(RAS_UPDATE, ++count5, "no exclusive support");
  spec_expect_log(RAS_UPDATE, RAS_SRC_WALK, -1, leaf, 48'hFFFF_FFFF_FFFF, 0, "no exclusive support");
  expect_ok(2, va, 0, 0, "same page once the exclusive read is granted");

  $display("spec_pairs: loads and stores on every port with a third of the pairs lost");
  build.table_a  = 0;
  build.table_af = 0;
  for (int k = 0; k < 16; k++) begin
    hot[k] = region(10 + k) + 48'h0000_0000_3000;
    map_va(n, hot[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
           build.hattr());
  end
  mem.break_percent = 30;
  for (int r = 0; r < 8; r++)
    for (int p = 0; p < NUM_PORTS; p++)
      void'(issue(p, hot[$urandom % 16] + 48'(8 * r), p % 3 != 0 && $urandom % 2, $urandom % 2));
  wait_idle();
  mem.break_percent = 0;
  repeat (50) @(posedge clk);
  spec_watch = 0;
  $display("spec_pairs: %0d exclusive writes checked against their reads", spec_pairs_seen);
  if (spec_pairs_seen < 40) fail("fewer than 40 exclusive writes seen");
endtask

// The error log of every class that names its core or address, and writes without effect
static task automatic test_spec_errlog();
  ctx_t n = make_nested(64, 5);
  ctx_t alt = make_nested(64, 6, n.s2root);
  int c1 = NUM_CORES - 1;
  bit [47:0] va = region(12'hA05) + 48'h0000_0000_6000;
  bit [47:0] slow_va = region(12'hB07) + 48'h0000_0000_3000;
  bit [47:0] pa0 = new_pa_chunk();
  bit [47:0] pa1 = new_pa_chunk();
  bit [47:0] cmd_addr = va | 48'hABC;
  int reads_before, a, b, s;
  int hits[$];
  bit [31:0] v;
  map_va(n, va, new_ipa_chunk(), pa0, SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
  map_va(alt, va, new_ipa_chunk(), pa1, SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
  set_ctx(0, n);
  set_ctx(c1, n);
  clear_ras();
  reg_write(REG_IRQ_ENABLE, 32'h80);

  $display("spec_errlog: reserved commands log their own core and address and change nothing");
  for (int round = 0; round < 2; round++)
    for (int j = 0; j < 3; j++) begin
      hits.push_back(issue(j, va + 48'(8 * j), 0, 0));
      hits.push_back(issue(3 * c1 + j, va + 48'(8 * j), 0, 0));
    end
  foreach (hits[i]) wait_seq(hits[i]);
  hits.delete();
  reads_before = u_mem.reads;
  a = invalidate_nb(c1, 4'd8, cmd_addr, n.pcid, n.vmid);
  wait_inv(a);
  b = invalidate_nb(0, 4'd15, va, n.pcid, n.vmid);
  wait_inv(b);
  repeat (5) @(posedge clk);
  if (!err_irq) fail("err_irq low after an enabled reserved command");
  spec_expect_count(RAS_INV_TYPE, 2, "two reserved commands");
  spec_expect_log(RAS_INV_TYPE, RAS_SRC_SDN, c1, cmd_addr, 48'hFFFF_FFFF_FFFF, 1,
                  "reserved command from the last core");
  for (int j = 0; j < 3; j++) begin
    hits.push_back(issue(j, va + 48'(8 * j + 64), 0, 0));
    hits.push_back(issue(3 * c1 + j, va + 48'(8 * j + 64), 0, 0));
  end
  foreach (hits[i]) wait_seq(hits[i]);
  foreach (hits[i]) begin
    spec_expect_pa(hits[i], va + 48'(8 * (i / 2) + 64), pa0, SIZE_4K, "hit after reserved commands");
    if (seq_latency.exists(hits[i]) && seq_latency[hits[i]] != 2)
      fail($sformatf("port %0d: lookup answered in cycle %0d after the reserved commands, expected an L1 hit in cycle 2",
                     seq_port[hits[i]], seq_latency[hits[i]]));
  end
  if (u_mem.reads != reads_before)
    fail($sformatf("%0d memory reads after the reserved commands, expected none",
                   u_mem.reads - reads_before));

  $display("spec_errlog: ERRLOG_CLEAR, IRQ_STATUS and an APB error");
  reg_write(REG_ERRLOG_CLEAR, 0);
  reg_read(REG_ERRLOG_INFO, v);
  if (!v[0]) fail("writing 0 to ERRLOG_CLEAR cleared the log");
  reg_write(REG_ERRLOG_CLEAR, 1);
  reg_read(REG_ERRLOG_INFO, v);
  if (v[1:0] != 0) fail($sformatf("ERRLOG_INFO %h after ERRLOG_CLEAR", v));
  apb_expect(0, 12'h0A4, 0, 1);
  spec_expect_log(RAS_APB, RAS_SRC_CSR, 0, 48'h0A4, 48'hFFFF_FFFF_FFFF, 0, "unmapped APB read");
  spec_expect_count(RAS_APB, 1, "unmapped APB read");
  spec_expect_reg(REG_IRQ_STATUS, 32'hC0, "IRQ_STATUS with classes 6 and 7 pending");
  reg_write(REG_IRQ_STATUS, 32'h80);
  spec_expect_reg(REG_IRQ_STATUS, 32'h40, "IRQ_STATUS after W1C of class 7");
  if (err_irq) fail("err_irq high with only a disabled class pending");

  $display("spec_errlog: walk timeout logs the VA of the walk");
  map_va(n, slow_va, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
         build.hattr());
  reg_write(REG_ERRLOG_CLEAR, 1);
  reg_write(REG_WALK_TIMEOUT, 600);
  mem.stall[guest_leaf_addr(n, slow_va, 3) >> 3] = 1500;
  model.allow_timeout = 1;
  model.slow_memory = 0;
  s = issue(1, slow_va + 48'h123, 0, 0);
  wait_seq(s);
  spec_expect_error(s, CAUSE_TIMEOUT, slow_va + 48'h123, "stalled guest leaf");
  model.allow_timeout = 0;
  model.slow_memory = 1;
  repeat (10) @(posedge clk);
  spec_expect_log(RAS_TIMEOUT, RAS_SRC_WALK, -1, slow_va, 48'hFFFF_FFFF_F000, 0, "walk timeout");
  spec_expect_count(RAS_TIMEOUT, 1, "walk timeout");
  repeat (1600) @(posedge clk);
  mem.stall.delete();
  reg_write(REG_WALK_TIMEOUT, RESET_WALK_TIMEOUT);

  $display("spec_errlog: failed writes and COMMIT 0 leave the active context");
  reg_write(core_reg(0, CORE_PCID), {20'd0, alt.pcid});
  reg_write(core_reg(0, CORE_GROOT_LO), {alt.groot[19:0], 12'd0});
  reg_write(core_reg(0, CORE_GROOT_HI), {16'd0, alt.groot[35:20]});
  apb_expect(1, core_reg(0, CORE_MODE), 3, 1);
  apb_expect(1, core_reg(0, CORE_GROOT_LO), 32'hFFFF_F001, 1);
  apb_expect(1, core_reg(0, CORE_PCID), 32'h0000_1000, 1);
  spec_expect_reg(core_reg(0, CORE_MODE), MODE_NESTED, "MODE after a reserved write");
  spec_expect_reg(core_reg(0, CORE_GROOT_LO), {alt.groot[19:0], 12'd0},
                  "GROOT_LO after a failed write");
  spec_expect_reg(core_reg(0, CORE_PCID), alt.pcid, "PCID after a failed write");
  reg_write(core_reg(0, CORE_COMMIT), 0);
  apb_expect(1, core_reg(0, CORE_COMMIT), 3, 1);
  s = issue(1, va + 48'h200, 0, 0);
  wait_seq(s);
  spec_expect_pa(s, va + 48'h200, pa0, SIZE_4K, "after COMMIT 0 and a failed COMMIT");
  reg_write(core_reg(0, CORE_COMMIT), 1);
  s = issue(1, va + 48'h208, 0, 0);
  wait_seq(s);
  spec_expect_pa(s, va + 48'h208, pa1, SIZE_4K, "after COMMIT 1");

  $display("spec_errlog: PPROT bits 1 and 2 and the strobes of a read are ignored");
  begin
    bit [31:0] rd;
    bit err;
    apb(0, REG_ID, 0, rd, err, 4'h0, 3'b111);
    if (err || rd != 32'h5053_5401)
      fail($sformatf("read of ID with PPROT 111 and PSTRB 0: data %h PSLVERR %0d", rd, err));
  end
  apb_expect(1, REG_SCRUB_INTERVAL, 32'h0000_0200, 0, 4'hF, 3'b111);
  spec_expect_reg(REG_SCRUB_INTERVAL, 32'h0000_0200, "SCRUB_INTERVAL written with PPROT 111");

  $display("spec_errlog: a reserved command from every core in one cycle");
  reg_write(REG_ERRLOG_CLEAR, 1);
  reg_write(12'(ras_count_addr(RAS_INV_TYPE)), 0);
  begin
    bit [47:0] cmd[NUM_CORES];
    int seqs[$];
    bit [31:0] info;
    bit [47:0] logged;
    @(negedge clk);
    for (int c = 0; c < NUM_CORES; c++) begin
      cmd[c] = region(12'h800 + c) + 48'h0000_0000_1000 + 48'(16 * c);
      seqs.push_back(invalidate_nb(c, 4'(8 + c % 8), cmd[c], 12'(c), 16'(c)));
    end
    foreach (seqs[i]) wait_inv(seqs[i]);
    repeat (10) @(posedge clk);
    spec_expect_count(RAS_INV_TYPE, NUM_CORES, "a reserved command from every core");
    spec_read_log(info, logged);
    if (!info[0] || info[6:4] != RAS_INV_TYPE || info[10:8] != RAS_SRC_SDN ||
        info[1] != (NUM_CORES > 1) || info[14:12] >= NUM_CORES)
      fail($sformatf("ERRLOG_INFO %h after a reserved command from every core", info));
    else if (logged != cmd[info[14:12]])
      fail($sformatf("logged address %h, the command of core %0d had %h", logged, info[14:12],
                     cmd[info[14:12]]));
  end
endtask

// err_irq at the stated edge after every write of IRQ_STATUS and IRQ_ENABLE
static task automatic test_spec_irq_timing();
  clear_ras();
  reg_write(REG_IRQ_ENABLE, 32'h00);

  $display("spec_irq_timing: one APB error and one reserved command pending");
  apb_expect(1, REG_ID, 0, 1);
  invalidate(0, 4'd12, 48'h0000_0000_1000, 0, 0);
  repeat (10) @(posedge clk);
  spec_expect_reg(REG_IRQ_STATUS, 32'hC0, "IRQ_STATUS with classes 6 and 7 pending");
  if (err_irq) fail("err_irq high with every class disabled");

  $display("spec_irq_timing: IRQ_ENABLE writes");
  reg_write(REG_IRQ_ENABLE, 32'h80);
  spec_irq_follows(1, 2, "IRQ_ENABLE write enabling a pending class");
  reg_write(REG_IRQ_ENABLE, 32'h00);
  spec_irq_follows(0, 2, "IRQ_ENABLE write disabling every class");
  reg_write(REG_IRQ_ENABLE, 32'hC0);
  spec_irq_follows(1, 2, "IRQ_ENABLE write enabling both pending classes");

  $display("spec_irq_timing: IRQ_STATUS writes");
  reg_write(REG_IRQ_STATUS, 32'h80);
  repeat (2) @(posedge clk);
  if (!err_irq) fail("err_irq fell with an enabled class still pending");
  reg_write(REG_IRQ_STATUS, 32'h40);
  spec_irq_follows(0, 3, "IRQ_STATUS write clearing the last pending class");
  spec_expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after both classes were cleared");
endtask

// Keep every port busy: data 0 and fetch on one page, data 1 walking other pages
static task automatic spec_keep_traffic(bit [47:0] hot, bit [47:0] cold_base, int cold_pages);
  while (spec_busy) begin
    for (int p = 0; p < NUM_PORTS; p++)
      if (lk_q[p].size() == 0) begin
        if (p % 3 == 2)
          void'(issue(p, cold_base + 48'($urandom % cold_pages) * 48'h1000, 0, 0, 200));
        else void'(issue(p, hot + 48'(($urandom % 512) * 8), 0, 0));
      end
    @(posedge clk);
  end
endtask

// Invalidations across epoch wraps, each followed by a lookup on every port
static task automatic test_spec_inv_wrap();
  ctx_t n = make_nested(66, 7);
  bit [47:0] hot = region(1) + 48'h0000_0000_4000;
  bit [47:0] cold = region(2);
  bit [47:0] pa;
  int worst = 0;
  int s;
  int checks[$];
  map_va(n, hot, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
  for (int k = 0; k < 256; k++)
    map_va(n, cold + 48'(k) * 48'h1000, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K,
           build.gattr(), build.hattr());
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  mem.log_edits = 1;
  u_mem.fixed_latency = 40;
  spec_busy = 1;
  fork
    spec_keep_traffic(hot, cold, 256);
  join_none
  repeat (300) @(posedge clk);
  for (int r = 0; r < 12; r++) begin
    $display("spec_inv_wrap: round %0d, remap and seven other batches before the INVLPG", r);
    pa = new_pa_chunk();
    map_va(n, hot, new_ipa_chunk(), pa, SIZE_4K, SIZE_4K, build.gattr(), build.hattr());

    // Other batches first, so the covering command comes after the epoch wraps
    for (int f = 0; f < 7; f++)
      wait_inv(invalidate_nb((r + f + 1) % NUM_CORES, INV_GUEST_VA,
                             region(50) + 48'(f) * 48'h1000, n.pcid, 16'd67));
    s = invalidate_nb(r % NUM_CORES, INV_GUEST_VA, hot, n.pcid, n.vmid);
    wait_inv(s);
    if (inv_latency.exists(s) && inv_latency[s] > worst) worst = inv_latency[s];
    checks.delete();
    for (int p = 0; p < NUM_PORTS; p++) checks.push_back(issue(p, hot + 48'(8 * p), 0, 0));
    foreach (checks[i]) wait_seq(checks[i]);
    foreach (checks[i])
      spec_expect_pa(checks[i], hot + 48'(8 * i), pa, SIZE_4K,
                     $sformatf("round %0d, port %0d after inv_done", r, i));
  end
  spec_busy = 0;
  wait_idle(400000);
  u_mem.fixed_latency = 0;
  $display("spec_inv_wrap: worst covering INVLPG %0d cycles", worst);
  if (worst > 48) fail($sformatf("an INVLPG took %0d cycles, the bound is 48", worst));
endtask

// The walk timeout count across restarts by a changed descriptor and by an invalidation
static task automatic test_spec_timeout_restart();
  ctx_t n = make_nested(68, 9);
  bit [47:0] va = region(1) + 48'h0000_0000_5000;
  bit [47:0] vb = region(2) + 48'h0000_0000_7000;
  bit [47:0] vc = region(3) + 48'h0000_0000_1000;
  bit [47:0] leaf, new_ipa, word;
  int limit = 1000;
  int s, lat, edit_at;
  build.table_a  = 1;
  build.table_af = 1;
  map_va(n, va, new_ipa_chunk() + 48'h5000, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 0, 0), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  map_va(n, vb, new_ipa_chunk() + 48'h7000, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 1, 0), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  map_va(n, vc, new_ipa_chunk() + 48'h1000, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 1, 0), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  set_ctx(0, n);
  reg_write(REG_WALK_TIMEOUT, limit);
  u_mem.fixed_latency = 4;
  s = issue(1, vc, 0, 0);
  wait_seq(s);
  expect_rsp(s, STATUS_OK, CAUSE_NONE, "calibration walk");
  if (seq_latency.exists(s)) $display("spec_timeout_restart: a cold nested walk takes %0d cycles", seq_latency[s]);

  $display("spec_timeout_restart: a changed descriptor restarts the walk but not its count");
  leaf = guest_leaf_addr(n, va, 3);
  new_ipa = new_ipa_chunk() + 48'h5000;
  map_s2(n, new_ipa, new_pa_chunk(), SIZE_4K, build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  mem.log_edits = 1;
  mem.stall[guest_leaf_addr(n, va, 2) >> 3] = 400;
  mem.stall[s2_leaf_of(n, new_ipa) >> 3] = 4000;
  model.allow_timeout = 1;
  model.slow_memory = 0;
  spec_event_cycle = 0;
  fork
    spec_edit_on_excl(leaf, build.guest_leaf(new_ipa, 3, build.gattr(1, 1, 0, 0, 0, 0, 0, 0)),
                      FMT_GUEST);
  join_none
  s = issue(1, va, 0, 0);
  wait_seq(s);
  spec_expect_error(s, CAUSE_TIMEOUT, va, "walk whose new attempt stalls");
  model.allow_timeout = 0;
  model.slow_memory = 1;
  if (spec_event_cycle == 0) fail("the descriptor was not changed under its update pair");
  else if (seq_latency.exists(s)) begin
    lat = seq_latency[s];
    edit_at = int'(spec_event_cycle - seq_accept[s]);
    $display("spec_timeout_restart: edit at cycle %0d, TIMEOUT at cycle %0d after acceptance",
             edit_at, lat);
    if (lat < limit) fail($sformatf("TIMEOUT %0d cycles after acceptance, before the limit", lat));
    if (lat >= edit_at + limit)
      fail($sformatf("TIMEOUT %0d cycles after acceptance, so the count restarted at the edit (cycle %0d)",
                     lat, edit_at));
  end
  repeat (4200) @(posedge clk);
  mem.stall.delete();

  $display("spec_timeout_restart: an invalidation restarts the walk and its count");
  word = guest_leaf_addr(n, vb, 1);
  mem.stall[word >> 3] = 400;
  spec_event_cycle = 0;
  spec_read_cycle = 0;
  fork
    spec_inv_on_read(word, 350, 500, 0, n, vb);
  join_none
  s = issue(1, vb, 0, 0);
  wait_seq(s);
  if (spec_event_cycle == 0) fail("the INVLPG was not issued during the stalled read");
  else
    $display(
        "spec_timeout_restart: stalled read at cycle %0d, INVLPG at %0d, answer at %0d after acceptance",
        spec_read_cycle - seq_accept[s],
        spec_event_cycle - seq_accept[s],
        seq_latency[s]
    );
  expect_rsp(s, STATUS_OK, CAUSE_NONE,
             "walk restarted by an INVLPG and finishing within the limit of its restart");

  // The case shows the restart only if the walk outlived the limit counted from its start
  if (seq_latency.exists(s) && seq_latency[s] <= limit)
    fail($sformatf("the restarted walk took only %0d cycles, so it cannot show the count restart",
                   seq_latency[s]));
  mem.stall.delete();
  reg_write(REG_WALK_TIMEOUT, RESET_WALK_TIMEOUT);
  u_mem.fixed_latency = 0;
endtask

// Heavy back-pressure on every AXI channel, with fetches that carry the write bit
static task automatic test_spec_backpressure();
  ctx_t n = make_nested(69, 3);
  bit [47:0] hot[24];
  bit [47:0] rx = region(40) + 48'h0000_0000_1000;
  bit [47:0] nx = region(41) + 48'h0000_0000_1000;
  int s[$];
  int a, b;
  for (int k = 0; k < 24; k++) begin
    hot[k] = region(1 + k) + 48'h0000_0000_6000;
    map_va(n, hot[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
           build.hattr());
  end
  map_va(n, rx, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         0, 1, 0, 0, 0, 0, 0, 0), build.hattr());
  map_va(n, nx, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 1, 0, 0, 0, 0, 0), build.hattr());
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);

  $display("spec_backpressure: fetch ports ignore the write bit");
  a = issue(0, rx, 1, 0);
  b = issue(0, nx, 1, 0);
  wait_seq(a);
  wait_seq(b);
  expect_rsp(a, STATUS_OK, CAUSE_NONE, "fetch with the write bit of a read-only executable page");
  expect_rsp(b, STATUS_FAULT, CAUSE_PERM_EXEC, "fetch with the write bit of a writable NX page");

  $display("spec_backpressure: AR, AW and W ready one cycle in twenty, lost pairs");
  u_mem.ready_percent = 5;
  u_mem.min_latency = 5;
  u_mem.max_latency = 50;
  mem.break_percent = 20;
  spec_pairs_seen = 0;
  spec_watch = 1;
  fork
    spec_watch_pairs();
  join_none
  for (int r = 0; r < 16; r++)
    for (int p = 0; p < NUM_PORTS; p++)
      s.push_back(issue(p, hot[$urandom % 24] + 48'(8 * r), $urandom % 2, $urandom % 2));
  foreach (s[i]) wait_seq(s[i]);
  wait_idle();
  mem.break_percent = 0;
  u_mem.ready_percent = 70;
  u_mem.min_latency = 2;
  u_mem.max_latency = 30;
  repeat (50) @(posedge clk);
  spec_watch = 0;
  foreach (s[i]) if (seq_rsp.exists(s[i]) && seq_rsp[s[i]].status != STATUS_OK)
    fail($sformatf("lookup %0d under back-pressure: %s", i, rsp_str(seq_rsp[s[i]])));
  $display("spec_backpressure: %0d lookups answered, %0d exclusive writes checked", s.size(),
           spec_pairs_seen);
  if (spec_pairs_seen < 20) fail("fewer than 20 exclusive writes under back-pressure");
  for (int k = 0; k < 24; k++) expect_ok(1, hot[k] + 48'h100, 0, 0, "after back-pressure");
endtask

// Flip the L1, 4 KiB L2 and nested TLB entries of one page and IPA
static task automatic spec_flip_page(bit [47:0] va, bit [47:0] ipa, bit [15:0] vmid,
                                     output int l1, output int l2, output int ntlb);
  flip_entry(FLIP_L1, va[47:12], vmid, l1);
  flip_entry(FLIP_L2, va[47:12], vmid, l2);
  flip_entry(FLIP_PWC, ipa[47:12], vmid, ntlb);
endtask

// Parity errors found by a walk, and in entries that an invalidation is clearing
static task automatic test_spec_ras_sdn();
  ctx_t n = make_nested(70, 4);
  bit [47:0] va, ipa, old_ipa, pa;
  int flipped[3];
  int count_before[3];
  int count_after[3];
  int kinds[3] = '{INV_GUEST_VA, INV_GUEST_PCID, INV_S2_IPA};
  int s[$];
  int inv;
  build.table_a  = 1;
  build.table_af = 1;
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  clear_ras();
  reg_write(REG_CTRL, 0);
  mem.log_edits = 1;

  for (int round = 0; round < 7; round++) begin
    bit clearing = round > 0;
    int kind = kinds[(round + 2) % 3];
    va  = region(1 + round) + 48'h0000_0000_5000;
    ipa = new_ipa_chunk() + 48'h5000;
    map_va(n, va, ipa, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
           1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));

    // Fill every ITLB, DTLB, the L2 and the nested TLB with the page
    s.delete();
    for (int p = 0; p < NUM_PORTS; p++) s.push_back(issue(p, va, 0, 0));
    foreach (s[i]) wait_seq(s[i]);
    wait_idle();

    // Remap the page, by its guest leaf or by its stage-2 leaf
    pa = new_pa_chunk();
    old_ipa = ipa;
    if (clearing) begin
      if (kind == INV_S2_IPA) map_s2(n, ipa, pa, SIZE_4K, build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
      else begin
        ipa = new_ipa_chunk() + 48'h5000;
        map_va(n, va, ipa, pa, SIZE_4K, SIZE_4K, build.gattr(1, 1, 0, 0, 0, 0, 1, 1), build.hattr(
               1, 1, 1, 1, 0, MT_WB, 1));
      end
    end
    for (int k = 0; k < 3; k++) begin
      bit [31:0] v;
      reg_read(12'(ras_count_addr(k)), v);
      count_before[k] = v;
    end
    spec_flip_page(va, old_ipa, n.vmid, flipped[0], flipped[1], flipped[2]);
    $display("spec_ras_sdn: round %0d, %s, %0d L1, %0d L2 and %0d nested TLB entries flipped",
             round, clearing ? $sformatf("invalidation type %0d", kind) : "no invalidation",
             flipped[0], flipped[1], flipped[2]);
    if (flipped[0] != 2 * NUM_CORES)
      fail($sformatf("%0d L1 copies flipped, expected %0d", flipped[0], 2 * NUM_CORES));
    if (!clearing && (flipped[1] == 0 || flipped[2] == 0))
      fail("no L2 or nested TLB entry of the page was found to flip");

    // Lookups from a later cycle in each round, spread over the invalidation
    s.delete();
    @(negedge clk);
    if (clearing) begin
      inv = invalidate_nb(round % NUM_CORES, 4'(kind), kind == INV_S2_IPA ? ipa : va, n.pcid,
                          n.vmid);
      repeat (2 * (round - 1)) @(negedge clk);
    end
    for (int p = 0; p < NUM_PORTS; p++)
      for (int k = 0; k < 12; k++) s.push_back(issue(p, va + 48'(8 * k), 0, 0, 1));
    if (clearing) wait_inv(inv);
    foreach (s[i]) wait_seq(s[i]);
    wait_idle();
    for (int k = 0; k < 3; k++) begin
      bit [31:0] v;
      reg_read(12'(ras_count_addr(k)), v);
      count_after[k] = v;
    end
    $display("spec_ras_sdn: round %0d, COUNT0 to COUNT2 rose by %0d, %0d and %0d", round,
             count_after[0] - count_before[0], count_after[1] - count_before[1],
             count_after[2] - count_before[2]);
    for (int k = 0; k < 3; k++) begin
      int added = count_after[k] - count_before[k];
      if (!clearing && added != flipped[k])
        fail($sformatf("round %0d: COUNT%0d rose by %0d with %0d corrupt entries found",
                       round, k, added, flipped[k]));
      if (clearing && (added < 0 || added > flipped[k]))
        fail($sformatf("round %0d: COUNT%0d rose by %0d with %0d corrupt entries", round, k, added,
                       flipped[k]));
    end

    // Every port returns the current translation
    if (clearing) begin
      s.delete();
      for (int p = 0; p < NUM_PORTS; p++) s.push_back(issue(p, va + 48'h100, 0, 0));
      foreach (s[i]) wait_seq(s[i]);
      foreach (s[i])
        spec_expect_pa(s[i], va + 48'h100, pa, SIZE_4K,
                       $sformatf("round %0d, port %0d after the invalidation", round, i));
    end
  end
endtask

// Dispatch of the tests in this file
static task automatic run_spec_test(string name, output bit found);
  found = 1;
  case (name)
    "spec_reset": test_spec_reset();
    "spec_bus_errors": test_spec_bus_errors();
    "spec_pairs": test_spec_pairs();
    "spec_errlog": test_spec_errlog();
    "spec_inv_wrap": test_spec_inv_wrap();
    "spec_timeout_restart": test_spec_timeout_restart();
    "spec_irq_timing": test_spec_irq_timing();
    "spec_backpressure": test_spec_backpressure();
    "spec_ras_sdn": test_spec_ras_sdn();
    "l2_fill_window": test_l2_fill_window();
    default: found = 0;
  endcase
endtask

// Second core's miss swept across the end of the first core's walk
static bit window_on = 0;
static longint window_cycle = 0;
static bit [47:0] window_leaf = 0;
static int window_leaf_reads = 0;
static bit window_leaf_open = 0;
static bit [3:0] window_leaf_id = 0;
static longint window_leaf_data = 0;
static int window_port[2];
static longint window_accept[2];
static longint window_answer[2];

// Time the watched ports and the reads of one leaf descriptor, all on one cycle count
static task automatic window_monitor();
  while (window_on) begin
    @(posedge clk);
    window_cycle++;
    if (m_axi_rvalid && m_axi_rready && window_leaf_open && m_axi_rid == window_leaf_id) begin
      window_leaf_open = 0;
      if (window_leaf_data == 0) window_leaf_data = window_cycle;
    end
    if (m_axi_arvalid && m_axi_arready && m_axi_araddr == window_leaf) begin
      window_leaf_reads++;
      window_leaf_open = 1;
      window_leaf_id   = m_axi_arid;
    end
    for (int k = 0; k < 2; k++) begin
      int p = window_port[k];
      if (lk_req_valid[p] && lk_req_ready[p]) window_accept[k] = window_cycle;
      if (lk_rsp_valid[p]) window_answer[k] = window_cycle;
    end
  end
endtask

static function automatic void window_arm(bit [47:0] leaf);
  window_leaf = leaf;
  window_leaf_reads = 0;
  window_leaf_open = 0;
  window_leaf_data = 0;
  for (int k = 0; k < 2; k++) begin
    window_accept[k] = 0;
    window_answer[k] = 0;
  end
endfunction

static function automatic string window_list(int offsets[$]);
  string text = "";
  foreach (offsets[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", offsets[k])};
  return text;
endfunction

static function automatic void window_check(int seq, bit [47:0] va, bit [47:0] pa, string what);
  rsp_t r;
  if (!seq_rsp.exists(seq)) begin
    fail($sformatf("%s: no response", what));
    return;
  end
  r = seq_rsp[seq];
  if (r.status != STATUS_OK || r.pa != pa || r.size != SIZE_4K)
    fail($sformatf("%s: got %s, expected OK pa=%h size=%0d", what, rsp_str(r), pa, SIZE_4K));
endfunction

static task automatic test_l2_fill_window();
  localparam int FirstOffset = -24;
  localparam int LastOffset = 48;
  localparam int Latency = 60;
  ctx_t h = make_host(12'h3a);
  bit [47:0] va_base = region(40);
  bit [47:0] pa_base = new_pa_chunk();
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  int page = 0;
  int walk_time = -1;
  int doubled[$];
  int late[$];
  int worst = 0;
  longint limit;

  // Map one 2 MiB table of fresh pages with AF set, so that no walk writes
  for (int k = 0; k < 3 + LastOffset - FirstOffset + 1; k++)
    map_va(h, va_base + 48'(k) * 48'h1000, 0, pa_base + 48'(k) * 48'h1000, SIZE_4K, SIZE_4K,
           build.gattr(), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  set_ctx(0, h);
  set_ctx(c1, h);
  u_mem.fixed_latency = Latency;
  u_mem.ready_percent = 100;
  window_port[0] = 1;
  window_port[1] = 3 * c1 + 1;
  window_on = 1;
  fork
    window_monitor();
  join_none

  // Warm the walk caches on the table, then time two lone walks
  $display("l2_fill_window: %0d-cycle reads, warming the walk caches", Latency);
  expect_ok(1, va_base + 48'h10, 0, 0, "warm-up lookup");
  page = 1;
  for (int k = 0; k < 2; k++) begin
    bit [47:0] va = va_base + 48'(page) * 48'h1000;
    int s;
    wait_idle();
    repeat (20) @(posedge clk);
    window_arm(build.host_slot(h.hroot, va, 3, 0));
    @(negedge clk);
    s = issue(1, va + 48'h10, 0, 0);
    wait_seq(s);
    window_check(s, va + 48'h10, pa_base + 48'(page) * 48'h1000 + 48'h10, "lone lookup");
    $display("l2_fill_window: lone walk %0d: leaf data %0d cycles after acceptance, answer after %0d, %0d leaf reads",
             k, window_leaf_data - window_accept[0], window_answer[0] - window_accept[0],
             window_leaf_reads);
    if (window_leaf_reads != 1 || window_leaf_data == 0)
      fail($sformatf("lone walk %0d read its leaf %0d times", k, window_leaf_reads));
    else if (walk_time >= 0 && walk_time != int'(window_leaf_data - window_accept[0]))
      fail($sformatf("lone walks took %0d and %0d cycles to their leaf data", walk_time,
                     window_leaf_data - window_accept[0]));
    walk_time = int'(window_leaf_data - window_accept[0]);
    page++;
  end

  // Sweep the second core's acceptance across the leaf data of the first core's walk
  $display("l2_fill_window: second core accepted %0d to %0d cycles from the first walk's leaf data",
           FirstOffset, LastOffset);
  limit = bound_allowed(reg_timeout, 0, 0, bound_l1_flips);
  for (int offset = FirstOffset; offset <= LastOffset; offset++) begin
    bit [47:0] va = va_base + 48'(page) * 48'h1000;
    bit [47:0] pa = pa_base + 48'(page) * 48'h1000;
    longint second_at;
    int s0, s1;
    int seen;
    wait_idle();
    repeat (20) @(posedge clk);
    window_arm(build.host_slot(h.hroot, va, 3, 0));

    // Issue at a falling edge, so that the request is accepted two rising edges later
    @(negedge clk);
    s0 = issue(window_port[0], va + 48'h20, 0, 0);
    while (window_accept[0] == 0) @(negedge clk);
    second_at = window_accept[0] + walk_time + offset;
    while (window_cycle < second_at - 2) @(negedge clk);
    s1 = issue(window_port[1], va + 48'h30, 0, 0);
    wait_seq(s0);
    wait_seq(s1);
    repeat (4) @(posedge clk);

    // Check the answers, the walk count and the answer times
    window_check(s0, va + 48'h20, pa + 48'h20, $sformatf("offset %0d, first core", offset));
    window_check(s1, va + 48'h30, pa + 48'h30, $sformatf("offset %0d, second core", offset));
    seen = (window_leaf_data == 0) ? 0 : int'(window_accept[1] - window_leaf_data);
    $display("l2_fill_window: offset %0d: second core accepted %0d cycles from the leaf data, %0d leaf reads, answers after %0d and %0d cycles",
             offset, seen, window_leaf_reads, window_answer[0] - window_accept[0],
             window_answer[1] - window_accept[1]);
    if (window_leaf_data == 0 || int'(window_leaf_data - window_accept[0]) != walk_time)
      fail($sformatf("offset %0d: first walk took %0d cycles to its leaf data, not %0d", offset,
                     window_leaf_data - window_accept[0], walk_time));
    if (seen != offset)
      fail($sformatf("offset %0d: second core accepted at offset %0d", offset, seen));
    if (window_leaf_reads != 1) doubled.push_back(offset);
    for (int k = 0; k < 2; k++) begin
      int answer = int'(window_answer[k] - window_accept[k]);
      if (answer > worst) worst = answer;
      if (answer > limit) late.push_back(offset);
    end
    page++;
  end
  window_on = 0;
  u_mem.fixed_latency = 0;
  u_mem.ready_percent = 70;

  $display("l2_fill_window: %0d offsets, %0d with more than one leaf read, worst answer %0d cycles, bound %0d",
           LastOffset - FirstOffset + 1, doubled.size(), worst, limit);
  if (doubled.size() > 0)
    fail($sformatf("the leaf was read more than once at offsets %s", window_list(doubled)));
  if (late.size() > 0) fail($sformatf("answers past the bound at offsets %s", window_list(late)));
endtask
