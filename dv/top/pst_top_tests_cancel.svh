// Top-level cancel tests

typedef struct {
  longint    cycle;
  bit [3:0]  id;
  bit [47:0] addr;
  bit        excl;
  bit [1:0]  resp;
} cn_beat_t;

static bit cn_watch = 0;
static cn_beat_t cn_ar[$];
static cn_beat_t cn_r[$];
static cn_beat_t cn_aw[$];
static cn_beat_t cn_b[$];
static bit [47:0] cn_rd_addr[16];
static bit cn_rd_excl[16];
static bit [47:0] cn_wr_addr[16];
static int cn_checks = 0;

// Longest wait for one lookup, so that a hang fails the test early
localparam int CN_WAIT = 60000;

static function automatic void cn_fail(string msg);
  fail({"cancel: ", msg});
endfunction

// Record the AXI handshakes between edges, each numbered by the edge that takes it
static task automatic cn_monitor();
  while (cn_watch) begin
    @(negedge clk);
    if (!rst_n) continue;
    if (m_axi_rvalid && m_axi_rready)
      cn_r.push_back('{cycle + 1, m_axi_rid, cn_rd_addr[m_axi_rid], cn_rd_excl[m_axi_rid],
                       m_axi_rresp});
    if (m_axi_bvalid && m_axi_bready)
      cn_b.push_back('{cycle + 1, m_axi_bid, cn_wr_addr[m_axi_bid], 1'b1, m_axi_bresp});
    if (m_axi_arvalid && m_axi_arready) begin
      cn_ar.push_back('{cycle + 1, m_axi_arid, m_axi_araddr, m_axi_arlock, 2'b00});
      cn_rd_addr[m_axi_arid] = m_axi_araddr;
      cn_rd_excl[m_axi_arid] = m_axi_arlock;
    end
    if (m_axi_awvalid && m_axi_awready) begin
      cn_aw.push_back('{cycle + 1, m_axi_awid, m_axi_awaddr, m_axi_awlock, 2'b00});
      cn_wr_addr[m_axi_awid] = m_axi_awaddr;
    end
  end
endtask

static task automatic cn_start();
  cn_ar.delete();
  cn_r.delete();
  cn_aw.delete();
  cn_b.delete();
  cn_watch = 1;
  fork
    cn_monitor();
  join_none
endtask

// Last address handshake (AR or AW) after a cycle, or -1
static function automatic longint cn_last_addr(longint after);
  longint last = -1;
  for (int k = cn_ar.size() - 1; k >= 0 && cn_ar[k].cycle > after; k--)
    if (cn_ar[k].cycle > last) last = cn_ar[k].cycle;
  for (int k = cn_aw.size() - 1; k >= 0 && cn_aw[k].cycle > after; k--)
    if (cn_aw[k].cycle > last) last = cn_aw[k].cycle;
  return last;
endfunction

// Wait for the AR of one word after a cycle and give its cycle, or -1
static task automatic cn_wait_ar(bit [47:0] word, longint after, int limit, output longint at);
  int n = 0;
  at = -1;
  while (n++ < limit) begin
    for (int k = cn_ar.size() - 1; k >= 0 && cn_ar[k].cycle > after; k--)
      if (cn_ar[k].addr[47:3] == word[47:3]) at = cn_ar[k].cycle;
    if (at >= 0) return;
    @(negedge clk);
  end
endtask

// First handshake of an ID on a channel after a cycle, or -1
static function automatic longint cn_next(ref cn_beat_t q[$], bit [3:0] id, longint after);
  foreach (q[k]) if (q[k].cycle > after && q[k].id == id) return q[k].cycle;
  return -1;
endfunction

// Exclusive writes to a word after a cycle that were answered EXOKAY
static function automatic int cn_excl_done(bit [47:0] word, longint after);
  int n = 0;
  foreach (cn_b[k])
    if (cn_b[k].cycle > after && cn_b[k].addr[47:3] == word[47:3] && cn_b[k].resp == AXI_EXOKAY)
      n++;
  return n;
endfunction

// Map one page, with its guest leaf A and D and its final access flag chosen
static function automatic void cn_map(ctx_t n, bit [47:0] va, bit [47:0] ipa, bit [47:0] pa,
                                      bit a = 1, bit d = 1, bit af = 1);
  map_va(n, va & ~48'hFFF, ipa & ~48'hFFF, pa & ~48'hFFF, SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, a, d), build.hattr(1, 1, 1, 1, 0, MT_WB, af));
endfunction

// Lookup outcome checks
static function automatic void cn_expect_cancelled(int seq, string what);
  cn_checks++;
  if (!seq_done.exists(seq)) cn_fail($sformatf("%s: lookup %0d still open", what, seq));
  else if (!cancelled(seq))
    cn_fail($sformatf("%s: answered in cycle %0d (accepted %0d), expected it cancelled", what,
                      seq_answer_cycle[seq], seq_accept[seq]));
endfunction

static function automatic void cn_expect_answer(int seq, string what);
  cn_checks++;
  if (!seq_done.exists(seq)) cn_fail($sformatf("%s: lookup %0d never answered", what, seq));
  else if (cancelled(seq))
    cn_fail($sformatf("%s: cancelled in cycle %0d (accepted %0d), expected an answer", what,
                      seq_cancel_cycle[seq], seq_accept[seq]));
  else expect_rsp(seq, STATUS_OK, CAUSE_NONE, what);
endfunction

static task automatic cn_expect_ok(int port, bit [47:0] va, bit write, bit user, string what);
  int s = issue(port, va, write, user);
  wait_seq(s, CN_WAIT);
  cn_expect_answer(s, what);
endtask

static function automatic string cn_outcome(int seq);
  string text;
  if (cancelled(seq)) text = "cancelled";
  else text = "answered";
  return text;
endfunction

// Let the memory drain and the block settle between trials
static task automatic cn_settle();
  wait_idle();
  drain_memory();
  wait_cycle(cycle);
endtask

static task automatic cn_cancel_count(output bit [31:0] v);
  reg_read(REG_CANCEL_COUNT, v);
endtask

// Check CANCEL_COUNT against the lookups cancelled since a count of cancels
static task automatic cn_check_count(longint cancels_before, int at_least, string what);
  bit [31:0] v;
  cn_cancel_count(v);
  $display("cancel: %s, CANCEL_COUNT %0d, %0d lookups cancelled", what, v,
           cancels - cancels_before);
  if (v < at_least)
    cn_fail($sformatf("%s: CANCEL_COUNT %0d, expected at least %0d", what, v, at_least));
  if (v > cancels - cancels_before)
    cn_fail($sformatf("%s: CANCEL_COUNT %0d above the %0d cancelled lookups", what, v,
                      cancels - cancels_before));
endtask

// Fresh misses on every port of some cores, each of which must be answered. A
// lost L1 miss-queue entry shows here as a lookup that is never accepted.
static task automatic cn_burst(ctx_t n, int first_core, int last_core, int per_core,
                               bit [47:0] va_base, string what);
  bit [47:0] ipa = new_ipa_chunk();
  bit [47:0] pa = new_pa_chunk();
  int s[$];
  int k = 0;
  for (int c = first_core; c <= last_core; c++)
    for (int j = 0; j < per_core; j++) begin
      bit [47:0] off = 48'(k) * 48'h1000;
      cn_map(n, va_base + off, ipa + off, pa + off);
      s.push_back(issue(3 * c + j % 3, va_base + off + 48'(j * 8), (j % 3) == 2, j % 2));
      k++;
    end
  $display("cancel: %s, %0d fresh misses on cores %0d to %0d", what, s.size(), first_core,
           last_core);
  foreach (s[i]) wait_seq(s[i], CN_WAIT);
  foreach (s[i]) cn_expect_answer(s[i], $sformatf("%s, miss %0d", what, i));
endtask

// Merged misses of two cores, one of which flushes
static task automatic test_cancel_merge_cores();
  ctx_t n;
  bit [47:0] base = region(210);
  bit [47:0] ipa = new_ipa_chunk();
  bit [47:0] pa = new_pa_chunk();
  int other = 1;
  int trial = 0;
  longint cancels0;
  build.table_a  = 1;
  build.table_af = 1;
  n = make_nested(210, 3);
  for (int k = 0; k < 32; k++)
    cn_map(n, base + 48'(k) * 48'h1000, ipa + 48'(k) * 48'h1000, pa + 48'(k) * 48'h1000);
  set_ctx(0, n);
  set_ctx(other, n);
  u_mem.fixed_latency = 100;
  u_mem.ready_percent = 100;
  cn_expect_ok(1, base, 0, 0, "warm walk caches");
  cn_start();
  cancels0 = cancels;

  // Sweep which core misses first, the gap, the flush time and the flushed port
  for (int order = 0; order < 2; order++)
  for (int gap = 0; gap < 2; gap++)
  for (int late = 0; late < 2; late++)
  for (int fport = 0; fport < 3; fport++) begin
    bit [47:0] va = base + 48'(trial + 1) * 48'h1000;
    int oport = 3 * other + 1 + (trial % 2);
    bit owrite = (oport % 3) == 2 && (trial % 4) >= 2;
    bit fwrite = fport == 2;
    int g = gap ? 24 : 1;
    int d = late ? 60 : 3;
    longint a, f;
    int sf, so;
    string what, first;
    if (order == 0) first = "flushing core";
    else first = "other core";
    what = $sformatf("merge_cores trial %0d (%s first, gap %0d, flush %0d after, port %0d)",
                     trial, first, g, d, fport);
    a = now_cycle() + 2;
    if (order == 0) begin
      sf = issue_at(fport, va + 48'h10, -1, a, fwrite, 0);
      so = issue_at(oport, va + 48'h20, -1, a + g, owrite, 0);
    end else begin
      so = issue_at(oport, va + 48'h20, -1, a, owrite, 0);
      sf = issue_at(fport, va + 48'h10, -1, a + g, fwrite, 0);
    end
    f = a + g + d;
    flush_at(0, 3'b001 << fport, f);
    wait_seq(sf, CN_WAIT);
    wait_seq(so, CN_WAIT);
    if (seq_accept.exists(sf) && seq_accept[sf] >= f)
      cn_fail($sformatf("stimulus: %s, flushed lookup accepted in cycle %0d, flush in %0d", what,
                        seq_accept[sf], f));
    cn_expect_cancelled(sf, {what, ", flushed lookup"});
    cn_expect_answer(so, {what, ", other core's lookup"});
    $display("cancel: %s, other core answered after %0d cycles", what,
             seq_latency.exists(so) ? seq_latency[so] : -1);
    cn_settle();
    cn_expect_ok(fport, va + 48'h30, fwrite, 0, {what, ", same page again on the flushed port"});
    trial++;
  end
  cn_check_count(cancels0, 0, "merge_cores");
  u_mem.fixed_latency = 20;
  cn_burst(n, 0, other, 12, region(211), "merge_cores burst after the flushes");
  cn_watch = 0;
endtask

// Slice of a page, the XOR fold of its VPN
static function automatic int cn_slice_of(bit [47:0] va);
  int w = (NUM_SLICES == 4) ? 2 : 1;
  bit [35:0] vpn = va[47:12];
  int s = 0;
  for (int i = 0; i < 36; i += w) s ^= int'((vpn >> i) & 36'(NUM_SLICES - 1));
  return s;
endfunction

// Pages of one slice for the park tests
static bit [47:0] cn_pages[$];
static int cn_page_next = 0;

// One round: eight misses hold the slice's MSHRs on slow memory, further misses
// park behind them, then a flush cancels parked misses or MSHR holders
static task automatic park_round(int round, bit flush_holders);
  int half = (NUM_CORES + 1) / 2;
  int hold_ports[$];
  int park_ports[$];
  int hs[$], hp[$], ps[$], pp[$];
  bit [47:0] hv[$], pv[$];
  bit flushed[int];
  bit [2:0] mask[int];
  bit [31:0] count0, count1;
  longint cancels0 = cancels;
  longint f;
  int holders_flushed = 0;
  int later;
  string what = $sformatf("park_full round %0d", round);
  for (int c = 0; c < half; c++) begin
    hold_ports.push_back(3 * c + 1);
    hold_ports.push_back(3 * c + 2);
  end
  for (int c = half; c < NUM_CORES; c++) begin
    park_ports.push_back(3 * c + 1);
    park_ports.push_back(3 * c + 2);
  end
  for (int c = half; c < NUM_CORES && c < half + 4; c++) park_ports.push_back(3 * c);
  later = (NUM_CORES == 2) ? 8 : park_ports.size();

  // Take the eight MSHRs of the slice
  u_mem.fixed_latency = 300;
  cn_cancel_count(count0);
  for (int k = 0; k < 8; k++) begin
    hp.push_back(hold_ports[k%hold_ports.size()]);
    hv.push_back(cn_pages[cn_page_next++] + 48'h8);
    hs.push_back(issue(hp[k], hv[k], 0, 0));
  end
  repeat (40) @(posedge clk);

  // Park further misses, and queue more behind the full park queue
  for (int k = 0; k < later; k++) begin
    pp.push_back(park_ports[k%park_ports.size()]);
    pv.push_back(cn_pages[cn_page_next++] + 48'h10);
    ps.push_back(issue(pp[k], pv[k], 0, 0));
  end
  repeat (60) @(posedge clk);

  // Flush ports of parked misses, or of MSHR holders and one parking core
  if (!flush_holders) begin
    for (int c = half; c < NUM_CORES; c++) mask[c] = ((c - half) % 2 == 0) ? 3'b111 : 3'b010;
    if (NUM_CORES == 2) mask[1] = 3'b011;
  end else begin
    for (int c = 0; c < half; c++) mask[c] = 3'b010;
    mask[NUM_CORES-1] = 3'b111;
  end
  f = now_cycle() + 2;
  foreach (mask[c]) begin
    flush_at(c, mask[c], f);
    for (int k = 0; k < 3; k++) if (mask[c][k]) flushed[3*c+k] = 1;
  end
  wait_cycle(f + 1);
  $display("cancel: %s, %0d MSHR misses and %0d later misses, flush in cycle %0d", what,
           hs.size(), ps.size(), f);

  // Flushed lookups are cancelled and every other one is answered
  foreach (hs[k]) begin
    wait_seq(hs[k], CN_WAIT);
    if (flushed.exists(hp[k])) begin
      cn_expect_cancelled(hs[k], $sformatf("%s, MSHR miss %0d port %0d", what, k, hp[k]));
      holders_flushed++;
    end else cn_expect_answer(hs[k], $sformatf("%s, MSHR miss %0d port %0d", what, k, hp[k]));
  end
  foreach (ps[k]) begin
    wait_seq(ps[k], CN_WAIT);
    if (flushed.exists(pp[k]))
      cn_expect_cancelled(ps[k], $sformatf("%s, later miss %0d port %0d", what, k, pp[k]));
    else cn_expect_answer(ps[k], $sformatf("%s, later miss %0d port %0d", what, k, pp[k]));
  end
  cn_settle();

  // Every flushed MSHR miss had a walk of its own in flight, which is cancelled
  cn_cancel_count(count1);
  $display("cancel: %s, CANCEL_COUNT rose by %0d, %0d lookups cancelled, %0d MSHR misses flushed",
           what, count1 - count0, cancels - cancels0, holders_flushed);
  if (count1 - count0 < holders_flushed)
    cn_fail($sformatf("%s: CANCEL_COUNT rose by %0d, below the %0d walks of flushed MSHR misses",
                      what, count1 - count0, holders_flushed));
  if (count1 - count0 > cancels - cancels0)
    cn_fail($sformatf("%s: CANCEL_COUNT rose by %0d, above the %0d cancelled lookups", what,
                      count1 - count0, cancels - cancels0));

  // Look the cancelled pages up again
  u_mem.fixed_latency = 30;
  foreach (hs[k])
    if (cancelled(hs[k])) cn_expect_ok(hp[k], hv[k] + 48'h20, 0, 0, {what, ", MSHR page again"});
  foreach (ps[k])
    if (cancelled(ps[k])) cn_expect_ok(pp[k], pv[k] + 48'h20, 0, 0, {what, ", later page again"});
endtask

static task automatic test_cancel_park_full();
  ctx_t n;
  bit [47:0] base = region(220);
  bit [47:0] ipa = new_ipa_chunk();
  bit [47:0] pa = new_pa_chunk();
  build.table_a  = 1;
  build.table_af = 1;
  n = make_nested(220, 4);
  for (int k = 1; k < 512 && cn_pages.size() < 96; k++)
    if (cn_slice_of(base + 48'(k) * 48'h1000) == 0) begin
      cn_map(n, base + 48'(k) * 48'h1000, ipa + 48'(k) * 48'h1000, pa + 48'(k) * 48'h1000);
      cn_pages.push_back(base + 48'(k) * 48'h1000);
    end
  cn_map(n, base, ipa, pa);
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  u_mem.fixed_latency = 30;
  u_mem.ready_percent = 100;
  cn_expect_ok(1, base, 0, 0, "warm walk caches");
  cn_start();
  $display("cancel: park_full, %0d pages of slice 0 in one 2 MiB region", cn_pages.size());
  park_round(1, 0);
  park_round(2, 1);
  park_round(3, 0);
  u_mem.fixed_latency = 20;
  cn_burst(n, 0, NUM_CORES - 1, 6, region(221), "park_full burst after the flushes");
  cn_watch = 0;
endtask

// Flush around the cycle in which the walk result reaches its MSHR
static task automatic test_cancel_result_cycle();
  ctx_t n;
  bit [47:0] base = region(230);
  bit [47:0] ipa = new_ipa_chunk();
  bit [47:0] pa = new_pa_chunk();
  int lat = 30;
  int lo = -6, hi = 12;
  int seen[int];
  int n_cancelled = 0, n_answered = 0;
  int page = 1;
  longint cancels0;
  build.table_a  = 1;
  build.table_af = 1;
  n = make_nested(230, 5);
  for (int k = 0; k < 64; k++)
    cn_map(n, base + 48'(k) * 48'h1000, ipa + 48'(k) * 48'h1000, pa + 48'(k) * 48'h1000);
  set_ctx(0, n);
  u_mem.fixed_latency = lat;
  u_mem.ready_percent = 100;
  cn_expect_ok(1, base, 0, 0, "warm walk caches");
  cn_start();
  cancels0 = cancels;

  // Anchor each flush on the read of the final stage-2 leaf, the walk's last read
  for (int t = lo - 2; t <= hi + 2; t++) begin
    bit [47:0] va = base + 48'(page) * 48'h1000;
    bit [47:0] leaf = s2_leaf_of(n, ipa + 48'(page) * 48'h1000);
    bit [47:0] gleaf = guest_leaf_addr(n, va, 3);
    longint start = cycle;
    longint ar, f, r_last, last_addr;
    int s, off, follow, leaf_reads;
    string what = $sformatf("result_cycle trial %0d", t);
    page++;
    s = issue(1, va + 48'h18, 0, 0);
    cn_wait_ar(leaf, start, 5000, ar);
    if (ar < 0) begin
      cn_fail($sformatf("%s: no read of the final stage-2 leaf %h", what, leaf));
      wait_seq(s, CN_WAIT);
      cn_settle();
      continue;
    end
    f = ar + lat + t;
    flush_at(0, 3'b010, f);
    wait_cycle(f + 1);
    wait_seq(s, CN_WAIT);
    cn_settle();
    r_last = -1;
    foreach (cn_r[k]) if (cn_r[k].cycle > start) r_last = cn_r[k].cycle;
    off = int'(f - r_last);
    seen[off] = seen.exists(off) ? seen[off] + 1 : 1;
    last_addr = cn_last_addr(start);
    if (cancelled(s)) begin
      n_cancelled++;
      if (last_addr > f + 16)
        cn_fail($sformatf("%s: address handshake in cycle %0d after the flush of a cancelled walk",
                          what, last_addr - f));
    end else n_answered++;
    if (cancelled(s))
      $display("cancel: %s, flush %0d cycles after the last read response, lookup cancelled",
               what, off);
    else
      $display("cancel: %s, flush %0d cycles after the last read response, answered in cycle %0d",
               what, off, seq_answer_cycle[s] - f);

    // A flush up to the last read response comes before any entry can be written, so the
    // page walks again from its guest leaf. After it, the entry may have been written
    // before the flush, and the next lookup is only reported.
    start = cycle;
    follow = issue(1, va + 48'h28, 0, 0);
    wait_seq(follow, CN_WAIT);
    cn_expect_answer(follow, {what, ", same page again"});
    leaf_reads = u_mem.addr_count(gleaf, start);
    if (cancelled(s) && off <= 0 && leaf_reads == 0)
      cn_fail($sformatf("%s: the next lookup of the page read no guest leaf, so the cancelled walk's translation was kept",
                        what));
    if (cancelled(s) && off > 0 && seq_latency.exists(follow))
      $display("cancel: %s, next lookup of the page answered in %0d cycles, %0d guest leaf reads",
               what, seq_latency[follow], leaf_reads);
  end

  // The sweep must reach every offset of the window
  for (int o = lo; o <= hi; o++)
    if (!seen.exists(o))
      cn_fail($sformatf("stimulus: no trial flushed %0d cycles after the last read response", o));
  $display("cancel: result_cycle, %0d trials cancelled, %0d answered", n_cancelled, n_answered);
  cn_check_count(cancels0, 0, "result_cycle");
  u_mem.fixed_latency = 20;
  cn_burst(n, 0, 0, 24, region(231), "result_cycle burst after the flushes");
  cn_watch = 0;
endtask

// Phases of an update pair, by where the flush cycle falls
localparam int CN_PHASES = 5;
static string cn_phase_name[CN_PHASES] = '{
    "before the first exclusive read",
    "exclusive read open",
    "read answered, write not taken",
    "write taken, response open",
    "between or after the pairs"
};

static function automatic int cn_pair_phase(longint after, longint f);
  longint xr = -1, rr = -1, aw = -1, b = -1;
  bit [3:0] id;

  // Take the last exclusive read handed to the bus by the flush cycle
  foreach (cn_ar[k])
    if (cn_ar[k].cycle > after && cn_ar[k].excl && cn_ar[k].cycle <= f) begin
      xr = cn_ar[k].cycle;
      id = cn_ar[k].id;
    end
  if (xr < 0) return 0;

  // Its response, write and write response, unless the ID went to another read first
  rr = cn_next(cn_r, id, xr);
  aw = cn_next(cn_aw, id, xr);
  if (aw >= 0 && cn_next(cn_ar, id, xr) >= 0 && cn_next(cn_ar, id, xr) < aw) aw = -1;
  b = (aw >= 0) ? cn_next(cn_b, id, aw) : -1;
  if (rr < 0 || f < rr) return 1;
  if (aw < 0 || f < aw) return 2;
  if (b < 0 || f < b) return 3;
  return 4;
endfunction

// Flush during the exclusive A/D pairs of a store walk
static task automatic test_cancel_ad_pair();
  ctx_t n;
  bit [47:0] base = region(240);
  bit [47:0] ipa = new_ipa_chunk();
  bit [47:0] pa = new_pa_chunk();
  int lat = 30;
  int step;
  int page = 1;
  int phases[CN_PHASES];
  int n_cancelled = 0;
  longint t_acc, t_xr, t_end, d_lo, d_hi;
  longint cancels0;
  int s;
  if (!$value$plusargs("step=%d", step)) step = 2;
  build.table_a  = 1;
  build.table_af = 1;
  n = make_nested(240, 6);
  cn_map(n, base, ipa, pa);
  for (int k = 1; k < 256; k++)
    cn_map(n, base + 48'(k) * 48'h1000, ipa + 48'(k) * 48'h1000, pa + 48'(k) * 48'h1000, 0, 0, 0);
  set_ctx(0, n);
  u_mem.fixed_latency = lat;
  u_mem.ready_percent = 100;
  cn_expect_ok(1, base, 0, 0, "warm walk caches");
  spec_watch = 1;
  fork
    spec_watch_pairs();
  join_none
  cn_start();
  cancels0 = cancels;
  for (int k = 0; k < CN_PHASES; k++) phases[k] = 0;

  // Time the three pairs of an unflushed store: access flag, A, then D
  t_acc = cycle;
  s = issue(2, base + 48'h1000, 1, 0);
  wait_seq(s, CN_WAIT);
  cn_settle();
  expect_rsp(s, STATUS_OK, CAUSE_NONE, "ad_pair calibration store");
  t_xr = -1;
  foreach (cn_ar[k]) if (cn_ar[k].cycle > t_acc && cn_ar[k].excl && t_xr < 0) t_xr = cn_ar[k].cycle;
  t_end = (cn_b.size() > 0) ? cn_b[$].cycle : -1;
  if (t_xr < 0 || cn_aw.size() != 3) begin
    cn_fail($sformatf("ad_pair calibration: %0d exclusive writes, expected 3 pairs", cn_aw.size()));
    return;
  end
  t_acc = seq_accept[s];
  d_lo = t_xr - t_acc - 6;
  d_hi = t_end - t_acc + 4;
  page = 2;
  $display("cancel: ad_pair, pairs from cycle %0d to %0d after acceptance, flush sweep step %0d",
           t_xr - t_acc, t_end - t_acc, step);

  for (longint d = d_lo; d <= d_hi; d += step) begin
    bit [47:0] va = base + 48'(page) * 48'h1000;
    bit [47:0] gleaf = guest_leaf_addr(n, va, 3);
    bit [47:0] sleaf = s2_leaf_of(n, ipa + 48'(page) * 48'h1000);
    bit [63:0] gword, sword;
    longint a, f, last;
    int phase, n_s, n_g, aw_n;
    string what = $sformatf("ad_pair flush %0d cycles after acceptance", d);
    page++;
    a = now_cycle() + 2;
    s = issue_at(2, va + 48'h40, -1, a, 1, 0);
    f = a + d;
    flush_at(0, 3'b100, f);
    wait_cycle(f + 1);
    wait_seq(s, CN_WAIT);
    cn_settle();
    phase = cn_pair_phase(a - 1, f);
    phases[phase]++;

    // No access of a cancelled walk after cycle 16
    if (cancelled(s)) begin
      n_cancelled++;
      last = cn_last_addr(a - 1);
      if (last > f + 16)
        cn_fail($sformatf("%s: cancelled walk's address handshake in cycle %0d of the flush", what,
                          last - f));
    end

    // Bits set only by the exclusive writes seen, in the order access flag, A, D
    gword = mem.peek(gleaf);
    sword = mem.peek(sleaf);
    n_s = cn_excl_done(sleaf, a - 1);
    n_g = cn_excl_done(gleaf, a - 1);
    if (sword[HD_AF] != (n_s > 0) || gword[GD_A] != (n_g > 0) || gword[GD_D] != (n_g > 1))
      cn_fail($sformatf("%s: AF %0d A %0d D %0d, with %0d and %0d exclusive writes done", what,
                        sword[HD_AF], gword[GD_A], gword[GD_D], n_s, n_g));
    aw_n = 0;
    foreach (cn_aw[k]) begin
      bit [47:0] want;
      if (cn_aw[k].cycle <= a) continue;
      want = (aw_n == 0) ? sleaf : gleaf;
      if (cn_aw[k].addr[47:3] != want[47:3] || aw_n > 2)
        cn_fail($sformatf("%s: exclusive write %0d to %h out of order", what, aw_n,
                          cn_aw[k].addr));
      aw_n++;
    end
    $display("cancel: %s, %s, %s, %0d exclusive writes", what, cn_phase_name[phase],
             cn_outcome(s), aw_n);
    cn_expect_ok(2, va + 48'h80, 1, 0, {what, ", same page again"});
  end

  for (int k = 0; k < CN_PHASES; k++)
    $display("cancel: ad_pair, %0d flushes %s", phases[k], cn_phase_name[k]);
  for (int k = 1; k <= 3; k++)
    if (phases[k] == 0) cn_fail($sformatf("stimulus: no flush %s", cn_phase_name[k]));
  cn_check_count(cancels0, 0, "ad_pair");
  spec_watch = 0;
  u_mem.fixed_latency = 20;
  cn_burst(n, 0, 0, 24, region(241), "ad_pair burst after the flushes");
  cn_watch = 0;
endtask

// Flush around the expiry of a walk timeout
static task automatic test_cancel_timeout();
  ctx_t n;
  bit [47:0] base = region(250);
  bit [47:0] ipa = new_ipa_chunk();
  bit [47:0] pa = new_pa_chunk();
  int limit = 300;
  int stall = 700;
  int page = 1;
  int ended_timeout = 0, ended_cancel = 0, answered = 0;
  bit [31:0] t0, t1, c0, c1, irq;
  longint lat;
  int s;
  build.table_a  = 1;
  build.table_af = 1;
  n = make_nested(250, 7);
  for (int k = 0; k < 64; k++)
    cn_map(n, base + 48'(k) * 48'h1000, ipa + 48'(k) * 48'h1000, pa + 48'(k) * 48'h1000);
  set_ctx(0, n);
  u_mem.fixed_latency = 20;
  u_mem.ready_percent = 100;
  cn_expect_ok(1, base, 0, 0, "warm walk caches");
  clear_ras();
  reg_write(REG_WALK_TIMEOUT, limit);
  model.allow_timeout = 1;
  model.slow_memory = 0;
  cn_start();

  // Time an unflushed timeout on a stalled guest leaf
  mem.stall[guest_leaf_addr(n, base + 48'h1000, 3) >> 3] = stall;
  s = issue(1, base + 48'h1000, 0, 0);
  wait_seq(s, CN_WAIT);
  cn_settle();
  expect_rsp(s, STATUS_ERROR, CAUSE_TIMEOUT, "timeout calibration");
  lat = seq_latency.exists(s) ? seq_latency[s] : 0;
  $display("cancel: timeout, limit %0d, unflushed walk answered with TIMEOUT after %0d cycles",
           limit, lat);
  page = 2;

  // Sweep the flush over the expiry and the return of the error
  for (longint d = lat - 40; d <= lat + 2; d += 2) begin
    bit [47:0] va = base + 48'(page) * 48'h1000;
    longint a, f;
    int dt, dc;
    string what = $sformatf("timeout flush %0d cycles after acceptance", d);
    mem.stall[guest_leaf_addr(n, va, 3) >> 3] = stall;
    page++;
    reg_write(REG_IRQ_STATUS, 32'h1 << RAS_TIMEOUT);
    reg_read(12'(ras_count_addr(RAS_TIMEOUT)), t0);
    cn_cancel_count(c0);
    a = now_cycle() + 2;
    s = issue_at(1, va + 48'h30, -1, a, 0, 0);
    f = a + d;
    flush_at(0, 3'b010, f);
    wait_cycle(f + 1);
    wait_seq(s, CN_WAIT);
    cn_settle();
    reg_read(12'(ras_count_addr(RAS_TIMEOUT)), t1);
    cn_cancel_count(c1);
    reg_read(REG_IRQ_STATUS, irq);
    dt = int'(t1 - t0);
    dc = int'(c1 - c0);
    if (!cancelled(s)) begin
      answered++;
      expect_rsp(s, STATUS_ERROR, CAUSE_TIMEOUT, {what, ", answered before the flush"});
      if (dt != 1 || dc != 0)
        cn_fail($sformatf("%s: answered with a timeout, COUNT4 rose by %0d and CANCEL_COUNT by %0d",
                          what, dt, dc));
    end else begin
      if (dt + dc != 1 || dt < 0 || dc < 0)
        cn_fail($sformatf("%s: cancelled, COUNT4 rose by %0d and CANCEL_COUNT by %0d, expected one of them by 1",
                          what, dt, dc));
      if (dt == 1) ended_timeout++;
      if (dc == 1) ended_cancel++;
    end
    if (irq[RAS_TIMEOUT] != (dt > 0))
      cn_fail($sformatf("%s: IRQ_STATUS bit 4 is %0d with COUNT4 risen by %0d", what,
                        irq[RAS_TIMEOUT], dt));
    if (cancelled(s))
      $display("cancel: %s, cancelled, COUNT4 +%0d, CANCEL_COUNT +%0d", what, dt, dc);
    else $display("cancel: %s, answered, COUNT4 +%0d, CANCEL_COUNT +%0d", what, dt, dc);
  end
  $display("cancel: timeout, %0d answered, %0d cancelled walks ended by the timeout, %0d by the cancel",
           answered, ended_timeout, ended_cancel);
  if (answered == 0 || ended_timeout + ended_cancel == 0)
    cn_fail("stimulus: the sweep did not reach both sides of the response");

  // Without the stalls every page walks again
  mem.stall.delete();
  model.allow_timeout = 0;
  model.slow_memory = 1;
  reg_write(REG_WALK_TIMEOUT, RESET_WALK_TIMEOUT);
  for (int k = 1; k < page; k++)
    cn_expect_ok(1, base + 48'(k) * 48'h1000 + 48'h50, 0, 0, "page again without the stall");
  cn_burst(n, 0, 0, 24, region(251), "timeout burst after the flushes");
  cn_watch = 0;
endtask

// Walk-throughput load on every core but core 0
static bit cn_load_on = 0;
static int cn_order[$];
static bit [47:0] cn_load_base;
static bit [47:0] cn_load_hot;

static task automatic cn_load();
  while (cn_load_on) begin
    for (int c = 1; c < NUM_CORES; c++) begin
      for (int k = 1; k <= 2; k++)
        if (lk_q[3*c+k].size() < 2 && cn_order.size() > 0)
          void'(issue(3 * c + k, cn_load_base + 48'(cn_order.pop_front()) * 48'h1000, 0, 0));
      while (lk_q[3*c].size() < 2) void'(issue(3 * c, cn_load_hot + 48'h40, 0, 0));
    end
    @(posedge clk);
  end
endtask

static function automatic int cn_port_open(int p);
  int n = 0;
  for (int i = 0; i < 16; i++) if (id_busy[p][i]) n++;
  return n;
endfunction

// Reads of a table range handed to the bus in the last 400 cycles and not yet answered
static function automatic int cn_own_open(bit [35:0] lo, bit [35:0] hi);
  int n = 0;
  for (int k = cn_ar.size() - 1; k >= 0 && cn_ar[k].cycle > cycle - 400; k--)
    if (cn_ar[k].addr[47:12] >= lo && cn_ar[k].addr[47:12] < hi &&
        cn_next(cn_r, cn_ar[k].id, cn_ar[k].cycle) < 0)
      n++;
  return n;
endfunction

// Flush stop: last memory access of core 0's cancelled walks after each flush
static task automatic test_perf_flush();
  ctx_t others, own;
  bit [35:0] saved_alloc = build.next_table_pa;
  bit [35:0] own_lo = 36'h0A00_0000_0;
  bit [35:0] own_hi;
  bit [47:0] own_va[$];
  bit [47:0] own_ipa = new_ipa_chunk();
  bit [47:0] own_pa = new_pa_chunk();
  int next_own = 0;
  int rounds;
  int worst = 0;
  int with_reads = 0;
  int quiet = 200;
  bit open_end = 0;
  longint cancels0;
  bit [31:0] v;
  if (!$value$plusargs("flushes=%d", rounds)) rounds = 24;

  // Core 0's VM with its tables in a PA range of its own
  build.next_table_pa = own_lo;
  build.table_a = 1;
  build.table_af = 1;
  own = make_nested(131, 9);
  for (int k = 0; k < 800; k++) begin
    bit [47:0] va = 48'h0000_C000_0000 + 48'(k) * 48'h20_1000;
    map_va(own, va, own_ipa + 48'(k) * 48'h20_0000, own_pa + 48'(k) * 48'h1000, SIZE_4K, SIZE_4K,
           build.gattr(1, 1, 0, 0, 0, 0, k % 2, k % 2), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
    own_va.push_back(va);
  end
  own_hi = build.next_table_pa;
  build.next_table_pa = saved_alloc;
  $display("perf_flush: core 0 tables in pages %h to %h", own_lo, own_hi - 1);

  // The other cores run the load of the walk-throughput benchmark
  others = make_nested(122, 1);
  $display("perf_flush: building 16384 guest pages over randomly placed host pages");
  walk_footprint(others, 48'h0000_4000_0000, 48'h0001_0000_0000, 48'h0040_0000_0000, 16384, 1,
                 cn_order);
  cn_load_base = 48'h0000_4000_0000;
  cn_load_hot = region(40) + 48'h1000;
  map_va(others, cn_load_hot, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  if (build.next_table_pa > own_lo && saved_alloc < own_hi)
    cn_fail("stimulus: core 0's table range overlaps the other tables");
  set_ctx(0, own);
  for (int c = 1; c < NUM_CORES; c++) set_ctx(c, others);
  u_mem.fixed_latency = 60;
  u_mem.ready_percent = 100;
  for (int k = 0; k < 64; k++)
    void'(issue(1 + 3 * (1 + k % (NUM_CORES - 1)), cn_load_base + 48'(cn_order.pop_front()) * 48'h1000, 0, 0));
  wait_idle();
  cn_start();
  cancels0 = cancels;
  cn_load_on = 1;
  fork
    cn_load();
  join_none

  // Core 0 misses on every port, then stops and flushes all three
  for (int r = 0; r < rounds; r++) begin
    longint t0 = cycle;
    longint run = 200 + $urandom % 200;
    longint f, last;
    int outstanding_reads = 0;
    int stop;
    while (cycle < t0 + run) begin
      for (int p = 0; p < 3; p++)
        if (lk_q[p].size() == 0 && cn_port_open(p) < 2 && next_own < own_va.size())
          void'(issue(p, own_va[next_own++] + 48'h8, p == 2, 0));
      @(posedge clk);
    end

    // Go on until a read of core 0's tables is open, so the flush meets a walk in memory
    while (cn_own_open(own_lo, own_hi) == 0 && cycle < t0 + run + 4000) begin
      for (int p = 0; p < 3; p++)
        if (lk_q[p].size() == 0 && cn_port_open(p) < 2 && next_own < own_va.size())
          void'(issue(p, own_va[next_own++] + 48'h8, p == 2, 0));
      @(posedge clk);
    end
    while ((lk_q[0].size() + lk_q[1].size() + lk_q[2].size() > 0 || lk_req_valid[2:0] != 0) &&
           cycle < t0 + run + 2000)
      @(posedge clk);
    f = now_cycle() + 1;
    flush_at(0, 3'b111, f);
    wait_cycle(f + quiet);

    // Core 0 sends nothing in the window, so each access in its range is of a cancelled walk
    last = -1;
    for (int k = cn_ar.size() - 1; k >= 0 && cn_ar[k].cycle > f - 400; k--) begin
      bit [35:0] pg = cn_ar[k].addr[47:12];
      if (pg < own_lo || pg >= own_hi) continue;
      if (cn_ar[k].cycle > f && cn_ar[k].cycle > last) last = cn_ar[k].cycle;
      if (cn_ar[k].cycle <= f && cn_next(cn_r, cn_ar[k].id, cn_ar[k].cycle) > f)
        outstanding_reads++;
    end
    for (int k = cn_aw.size() - 1; k >= 0 && cn_aw[k].cycle > f; k--) begin
      bit [35:0] pg = cn_aw[k].addr[47:12];
      if (pg >= own_lo && pg < own_hi && cn_aw[k].cycle > last) last = cn_aw[k].cycle;
    end
    stop = (last < 0) ? 0 : int'(last - f);
    if (stop > quiet - 10) open_end = 1;
    if (stop > worst) worst = stop;
    if (outstanding_reads > 0) with_reads++;
    $display("perf_flush: flush %0d in cycle %0d, %0d lookups cancelled, %0d reads open, last access in cycle %0d",
             r, f, flush_log[$].cancelled, outstanding_reads, stop);
    if (stop > 16)
      cn_fail($sformatf("flush %0d: core 0 table access %0d cycles after the flush", r, stop));
  end
  cn_load_on = 0;
  wait_idle(400000);

  $display("PERF flush stop: worst %0d cycles over %0d flushes (target 16)", worst, rounds);
  if (open_end)
    $display("perf_flush: accesses went on to the end of a %0d-cycle window, so the worst stop is at least the figure above",
             quiet);
  $display("perf_flush: %0d of %0d flushes met core 0 reads in flight", with_reads, rounds);
  if (with_reads < rounds / 2)
    cn_fail($sformatf("stimulus: only %0d of %0d flushes met core 0 reads in flight", with_reads,
                      rounds));
  cn_cancel_count(v);
  $display("perf_flush: CANCEL_COUNT %0d, %0d lookups cancelled", v, cancels - cancels0);
  if (v == 0) cn_fail("CANCEL_COUNT is 0 after the flushes");
  if (v > cancels - cancels0)
    cn_fail($sformatf("CANCEL_COUNT %0d above the %0d cancelled lookups", v, cancels - cancels0));
  cn_burst(own, 0, 0, 24, 48'h0001_8000_0000, "perf_flush burst after the flushes");
  cn_watch = 0;
endtask

static task automatic run_cancel_test(string name, output bit found);
  found = 1;
  case (name)
    "cancel_merge_cores": test_cancel_merge_cores();
    "cancel_park_full": test_cancel_park_full();
    "cancel_result_cycle": test_cancel_result_cycle();
    "cancel_ad_pair": test_cancel_ad_pair();
    "cancel_timeout": test_cancel_timeout();
    "perf_flush": test_perf_flush();
    default: found = 0;
  endcase
endtask
