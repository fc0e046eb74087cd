// Top-level flush tests

// Flush driver
//
// Cycle numbers are those of the monitor: the values seen at the rising edge
// that ends cycle k are checked with cycle == k, and seq_accept[seq] and
// seq_answer_cycle[seq] give the cycles of a lookup's acceptance and response.
// now_cycle() returns the cycle in progress, which between edges is cycle + 1.
//
// flush(core, mask) drives lk_flush_valid[core] and the core's port mask for
// exactly one cycle, the cycle after the one in progress, and returns in the
// middle of the cycle after the flush, when its cancellations are recorded.
// flush_nb(core, mask) schedules the same flush without waiting, so several
// cores can flush in one cycle, and flush_at(core, mask, cycle) places it in a
// chosen cycle. A mask of 0 is driven with lk_flush_valid high, and
// flush_quiet_nb drives only the mask with lk_flush_valid low.
//
// The scoreboard cancels every lookup of a masked port that was accepted
// before the flush cycle and not answered by the end of it. cancelled(seq)
// tells whether a lookup was cancelled, seq_cancel_cycle[seq] gives the cycle,
// and wait_seq(seq) returns once a lookup is answered or cancelled. lookup()
// returns an all-zero response for a cancelled lookup, so check cancelled(). flushes and
// cancels count flushes with a mask and cancelled lookups, and flush_log keeps
// each flush with its cycle, core, mask and count of cancelled lookups.
//
// issue_at(port, va, id, at) presents a lookup with a chosen ID (or any free
// ID when id is negative) no earlier than cycle at. The driver takes the IDs
// of a port flushed in the next cycle as free, so a lookup can reuse the ID of
// a cancelled one in the flush cycle itself.
//
// u_mem.addr_log holds every AR and AW handshake (cycle, write, id, addr,
// excl) on the same cycle count, u_mem.addr_count(addr, from) counts the
// handshakes to one word from a cycle on, and u_mem.addr_last(from) gives the
// cycle of the last handshake from a cycle on, or -1.

static function automatic longint now_cycle();
  if (rst_n && clk && $time - tick_time > 7) return cycle + 2;
  return cycle + 1;
endfunction

static function automatic void flush_at(int core, bit [2:0] mask, longint at);
  flush_item_t f;
  f.core = core;
  f.mask = mask;
  f.at = at;
  f.quiet = 0;
  flush_q.push_back(f);
endfunction

static function automatic void flush_nb(int core, bit [2:0] mask);
  flush_at(core, mask, rst_n ? now_cycle() + 1 : 0);
endfunction

static function automatic void flush_quiet_nb(int core, bit [2:0] mask);
  flush_item_t f;
  f.core = core;
  f.mask = mask;
  f.at = rst_n ? now_cycle() + 1 : 0;
  f.quiet = 1;
  flush_q.push_back(f);
endfunction

static task automatic wait_cycle(longint at, int limit = 1000000);
  int n = 0;
  if (clk) @(negedge clk);
  while (cycle < at && n++ < limit) @(negedge clk);
endtask

static task automatic flush(int core, bit [2:0] mask);
  longint at = now_cycle() + 1;
  flush_at(core, mask, at);
  wait_cycle(at, 100);
endtask

static function automatic bit cancelled(int seq);
  return seq_cancelled.exists(seq);
endfunction

static function automatic int issue_at(int port, bit [47:0] va, int id, longint at, bit write = 0,
                                       bit user = 0);
  lk_item_t it;
  it.va = va;
  it.write = write;
  it.user = user;
  it.gap = 0;
  it.use_id = id >= 0;
  it.id = 4'(id);
  it.at = at;
  it.seq = next_seq++;
  seq_port[it.seq] = port;
  lk_q[port].push_back(it);
  return it.seq;
endfunction

// Flush tests

static int fl_checks = 0;
static int fl_failures = 0;

// Print up to 200 of the test's own failures, past the scoreboard's limit
static function automatic void fl_fail(string msg);
  errors++;
  fl_failures++;
  if (fl_failures <= 200) begin
    $display("[%0t] cycle %0d FAIL: flush: %s", $time, cycle, msg);
    $fflush();
  end
endfunction

// Fail unless a lookup ended as expected: 1 cancelled, 0 answered OK
static function automatic void expect_end(int seq, bit want_cancel, string what);
  fl_checks++;
  if (!seq_done.exists(seq)) fl_fail($sformatf("%s: lookup %0d still open", what, seq));
  else if (want_cancel && !cancelled(seq))
    fl_fail($sformatf("%s: answered in cycle %0d (accepted %0d), expected cancelled",
                      what, seq_answer_cycle[seq], seq_accept[seq]));
  else if (!want_cancel && cancelled(seq))
    fl_fail($sformatf("%s: cancelled in cycle %0d (accepted %0d), expected an answer",
                      what, seq_cancel_cycle[seq], seq_accept[seq]));
  else if (!want_cancel) expect_rsp(seq, STATUS_OK, CAUSE_NONE, what);
endfunction

static function automatic void expect_accept(int seq, longint at, string what);
  if (!seq_accept.exists(seq)) fl_fail($sformatf("stimulus: %s not accepted", what));
  else if (seq_accept[seq] != at)
    fl_fail($sformatf("stimulus: %s accepted in cycle %0d, wanted %0d", what, seq_accept[seq], at));
endfunction

// Smoke: a hit cancelled by a flush one cycle after its acceptance
static task automatic test_flush_smoke();
  ctx_t h = make_host(1);
  bit [47:0] va = 48'h0000_2345_6000;
  longint a;
  int s;
  map_va(h, va, 0, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
  set_ctx(0, h);
  expect_ok(1, va, 0, 0, "warm");
  wait_cycle(cycle);
  if (u_mem.cycle != cycle)
    fl_fail($sformatf("AXI model cycle %0d differs from the monitor cycle %0d", u_mem.cycle, cycle));
  a = now_cycle() + 3;
  s = issue_at(1, va + 8, 5, a);
  flush_at(0, 3'b010, a + 1);
  wait_cycle(a + 1);
  expect_accept(s, a, "hit");
  expect_end(s, 1, "hit flushed in cycle 1");
  s = issue(1, va + 16);
  wait_seq(s);
  expect_end(s, 0, "hit after the flush");
  flush(0, 3'b111);
  s = issue(1, va + 24);
  wait_seq(s);
  expect_end(s, 0, "hit after an idle flush");
  $display("flush: smoke %0d flushes, %0d cancelled", flushes, cancels);
endtask

// Lookup kinds of the offset sweeps
localparam int FL_HIT = 0;
localparam int FL_L2 = 1;
localparam int FL_WALK = 2;
localparam int FL_MERGE = 3;
localparam int FL_MQFULL = 4;

static ctx_t fl_ctx;
static bit [47:0] fl_ipa_base;
static bit [47:0] fl_pa_base;
static bit [47:0] fl_warm;
static int fl_pages = 0;
static int fl_stop_checked = 0;
static int fl_kind_trials[5];
static int fl_kind_cancelled[5];
static int fl_kind_at_flush[5];
static string fl_kind_name[5] = '{"hit", "L2 hit", "walk", "store replay", "full miss queue"};

// Map a fresh 4 KiB page in a 2 MiB region of its own. Step the page within
// its region too, so the pages spread over the L1 sets.
static function automatic bit [47:0] fl_new_page();
  bit [47:0] va = 48'h0000_5000_0000 + (48'(fl_pages) << 21) + (48'(fl_pages % 509) << 12);
  map_va(fl_ctx, va, fl_ipa_base + (48'(fl_pages) << 21), fl_pa_base + (48'(fl_pages) << 21),
         SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
  fl_pages++;
  return va;
endfunction

// Give cores 0 and 1 one nested context, and warm the page that reused IDs look up
static task automatic fl_setup();
  fl_ctx = make_nested(40, 7);
  fl_ipa_base = new_ipa_chunk();
  fl_pa_base = new_pa_chunk();
  set_ctx(0, fl_ctx);
  set_ctx(1 % NUM_CORES, fl_ctx);
  u_mem.fixed_latency = 6;
  u_mem.ready_percent = 100;
  fl_warm = fl_new_page();
  expect_ok(1, fl_warm, 0, 0, "warm page, port 1");
  expect_ok(2, fl_warm + 8, 0, 0, "warm page, port 2");
  for (int k = 0; k < 5; k++) begin
    fl_kind_trials[k] = 0;
    fl_kind_cancelled[k] = 0;
    fl_kind_at_flush[k] = 0;
  end
endtask

// Let the walks of cancelled lookups end before the next trial
static task automatic fl_settle();
  wait_idle();
  repeat (40) @(posedge clk);
  wait_cycle(cycle);
endtask

// Find an AXI handshake after cycle 16 of a flush. The write of an
// exclusive pair whose read was on the bus by cycle 16 is allowed, because the
// pair was handed to the memory port before then.
static function automatic string fl_late_access(longint f);
  for (int k = u_mem.addr_log.size() - 1; k >= 0 && u_mem.addr_log[k].cycle > f + 16; k--) begin
    bit paired = 0;
    if (u_mem.addr_log[k].write)
      for (int j = k - 1; j >= 0; j--)
        if (u_mem.addr_log[j].cycle <= f + 16 && !u_mem.addr_log[j].write &&
            u_mem.addr_log[j].excl && u_mem.addr_log[j].addr == u_mem.addr_log[k].addr) begin
          paired = 1;
          break;
        end
    if (!paired)
      return $sformatf("%s of %h in cycle %0d, %0d cycles after the flush",
                       u_mem.addr_log[k].write ? "AW" : "AR", u_mem.addr_log[k].addr,
                       u_mem.addr_log[k].cycle, u_mem.addr_log[k].cycle - f);
  end
  return "";
endfunction

// One trial: a lookup of the kind accepted in cycle a, a flush of its port in
// cycle a + offset (none if offset is negative), its ID taken by a hit in the
// flush cycle (reuse 0) or in the next (reuse 1). Returns the trial lookup's
// latency, or -1 if it was cancelled.
static task automatic fl_trial(int kind, int offset, int reuse, output int latency);
  bit [47:0] page = fl_new_page();
  int port = (kind == FL_MERGE || kind == FL_MQFULL) ? 2 : 1;
  bit [2:0] mask = (kind == FL_MERGE || kind == FL_MQFULL) ? 3'b100 : 3'b011;
  int id = $urandom % 16;
  int others[$];
  int s, r = -1;
  longint a, f;
  string what;

  // Warm the page where the kind needs it
  if (kind == FL_HIT) expect_ok(1, page, 0, 0, "warm hit page");
  if (kind == FL_L2) expect_ok(3 * (1 % NUM_CORES) + 1, page, 0, 0, "warm L2 page on core 1");
  fl_settle();

  // Place the lookup, the lookups it depends on, the flush and the reuse
  a = now_cycle() + 4 + MQ_ENTRIES;
  if (kind == FL_MERGE) others.push_back(issue_at(1, page, -1, a - 1));
  if (kind == FL_MQFULL)
    for (int k = 0; k < MQ_ENTRIES; k++)
      others.push_back(issue_at(1, fl_new_page(), -1, a - MQ_ENTRIES - 1));
  s = issue_at(port, page + 48'h10, id, a, kind == FL_MERGE);
  f = a + offset;
  if (offset >= 0) begin
    flush_at(0, mask, f);
    if (reuse >= 0 && offset > 0) r = issue_at(port, fl_warm + 48'h20, id, f + reuse);
  end
  what = $sformatf("%s offset %0d reuse %0d", fl_kind_name[kind], offset, reuse);

  // Check the outcome against the flush cycle
  wait_seq(s);
  if (r >= 0) wait_seq(r);
  foreach (others[k]) wait_seq(others[k]);
  if (kind != FL_MQFULL) expect_accept(s, a, what);
  latency = cancelled(s) ? -1 : seq_latency[s];
  if (offset >= 0 && seq_accept.exists(s)) begin
    longint eff = f - seq_accept[s];
    fl_kind_trials[kind]++;
    if (cancelled(s)) fl_kind_cancelled[kind]++;
    else if (seq_answer_cycle[s] == f) fl_kind_at_flush[kind]++;
    if (eff == 1) expect_end(s, 1, {what, ", flushed in cycle 1"});
    else if (eff <= 0) expect_end(s, 0, {what, ", accepted in or after the flush cycle"});
    else if (kind == FL_HIT) expect_end(s, 0, {what, ", hit answered by the flush cycle"});
    else if (!cancelled(s)) expect_end(s, 0, what);
    if (kind == FL_HIT && !cancelled(s) && seq_latency[s] != 2)
      fl_fail($sformatf("%s: hit answered in cycle %0d", what, seq_latency[s]));
  end else if (offset < 0) expect_end(s, 0, what);
  if (r >= 0) expect_end(r, 0, {what, ", lookup with the reused ID"});
  foreach (others[k]) expect_end(others[k], 0, {what, ", other lookup of the core"});

  // A cancelled walk that served only this lookup stops its reads by cycle 16.
  // Skip the check when the reused ID's hit page had left the L1, because its
  // own miss may read memory.
  fl_settle();
  if (offset >= 0 && cancelled(s) && (kind == FL_WALK || kind == FL_L2) &&
      (r < 0 || seq_latency.exists(r) && seq_latency[r] == 2)) begin
    string late = fl_late_access(f);
    fl_stop_checked++;
    if (late != "") fl_fail($sformatf("%s: cancelled walk still on the bus, %s", what, late));
  end

  // The page is still translated as the tables say
  expect_ok(port, page + 48'h18, 0, 0, {what, ", later lookup of the page"});
endtask

// Flush at every offset of a lookup's life, with and without a reused ID
static task automatic fl_sweep(int kind, int extra);
  int latency;
  fl_trial(kind, -1, -1, latency);
  $display("flush: %s lookup answered in %0d cycles without a flush", fl_kind_name[kind], latency);
  $fflush();
  if (latency < 2) begin
    fl_fail($sformatf("%s: reference lookup not answered", fl_kind_name[kind]));
    latency = 2;
  end
  // Take every offset near both ends of a long lookup and every third between
  for (int reuse = 0; reuse < 2; reuse++)
    for (int k = 0; k <= latency + extra; k += (k < 40 || k >= latency - 10) ? 1 : 3) begin
      int l;
      fl_trial(kind, k, reuse, l);
    end
  $display("flush: %s sweep, %0d trials, %0d cancelled, %0d answered in the flush cycle",
           fl_kind_name[kind], fl_kind_trials[kind], fl_kind_cancelled[kind],
           fl_kind_at_flush[kind]);
  $fflush();
  if (fl_kind_cancelled[kind] == 0) fl_fail($sformatf("%s sweep cancelled nothing", fl_kind_name[kind]));
endtask

static task automatic test_flush_offsets();
  fl_setup();
  fl_sweep(FL_HIT, 2);
  if (fl_kind_at_flush[FL_HIT] == 0) fl_fail("no hit was answered in the flush cycle");
  fl_sweep(FL_L2, 2);
  fl_sweep(FL_WALK, 2);
  fl_sweep(FL_MERGE, 2);
  fl_sweep(FL_MQFULL, 2);
  $display("flush: offsets %0d checks, %0d flush-stop windows checked, %0d flushes, %0d cancelled",
           fl_checks, fl_stop_checked, flushes, cancels);
  if (fl_stop_checked == 0) fl_fail("no cancelled walk was checked for its stop");
endtask

// A walk cancelled in mid-life, then a lookup of the same page in each of the
// next cycles, on the flushed port and on the other data port
static task automatic test_flush_refetch();
  int latency;
  int trials = 0;
  int offsets[4];
  fl_setup();
  fl_trial(FL_WALK, -1, -1, latency);
  $display("flush: walk answered in %0d cycles without a flush", latency);
  for (int mid = 0; mid < 2; mid++)
    for (int port = 1; port <= 2; port++)
      for (int d = 0; d <= 10; d++) begin
        bit [47:0] page = fl_new_page();
        int off = mid == 0 ? 3 : latency / 2;
        int s, t;
        longint a, f;
        string what = $sformatf("refetch flush offset %0d, port %0d, %0d cycles after the flush",
                                off, port, d);
        fl_settle();
        a = now_cycle() + 4;
        s = issue_at(1, page, -1, a);
        f = a + off;
        flush_at(0, 3'b010, f);
        t = issue_at(port, page + 48'h28, -1, f + d);
        wait_seq(s);
        wait_seq(t);
        expect_accept(s, a, what);
        expect_accept(t, f + d, {what, ", refetch"});
        expect_end(s, 1, {what, ", flushed walk"});
        expect_end(t, 0, {what, ", refetch"});
        trials++;
      end

  // A walk shared with core 1, flushed on core 0 only
  offsets = '{2, 5, 20, latency / 2};
  if (NUM_CORES > 1)
    foreach (offsets[j]) begin
      bit [47:0] page = fl_new_page();
      int s, t;
      longint a;
      string what = $sformatf("walk shared with core 1, flush offset %0d", offsets[j]);
      fl_settle();
      a = now_cycle() + 4;
      s = issue_at(1, page, -1, a);
      t = issue_at(4, page + 48'h30, -1, a + 1);
      flush_at(0, 3'b111, a + offsets[j]);
      wait_seq(s);
      wait_seq(t);
      expect_accept(s, a, what);
      expect_accept(t, a + 1, {what, ", core 1"});
      expect_end(s, 1, {what, ", core 0"});
      expect_end(t, 0, {what, ", core 1"});
      trials++;
    end
  fl_settle();
  $display("flush: refetch %0d trials, %0d checks, %0d flushes, %0d cancelled", trials, fl_checks,
           flushes, cancels);
endtask

// Keep a core's ports busy with a mix of hits and walks
static function automatic void fl_load(int core, int depth, int walk_percent);
  for (int k = 0; k < 3; k++) begin
    int p = 3 * core + k;
    while (lk_q[p].size() < depth) begin
      bit [47:0] va = ($urandom % 100 < walk_percent) ? fl_new_page() : fl_warm + 48'(($urandom % 512) * 8);
      void'(issue(p, va, k > 0 && $urandom % 4 == 0));
    end
  end
endfunction

// Wait until every port of a core holds an open lookup, loading them meanwhile
static task automatic fl_wait_busy(int core, int depth);
  for (int n = 0; n < 2000; n++) begin
    int busy = 0;
    fl_load(core, depth, 50);
    wait_cycle(cycle + 1);
    for (int k = 0; k < 3; k++)
      for (int i = 0; i < 16; i++)
        if (id_busy[3*core+k][i] && cycle - pending[3*core+k][i].accept_cycle > 4) begin
          busy++;
          break;
        end
    if (busy == 3) return;
  end
  fl_fail($sformatf("stimulus: core %0d never had a miss open on all three ports", core));
endtask

// Count what a flush cancelled on each port of its core
static function automatic int fl_cancelled_on(int port, longint f);
  int n = 0;
  foreach (seq_cancel_cycle[s]) if (seq_cancel_cycle[s] == f && seq_port[s] == port) n++;
  return n;
endfunction

static task automatic test_flush_masks();
  int n_cores = NUM_CORES < 4 ? NUM_CORES : 4;
  fl_setup();
  for (int c = 0; c < n_cores; c++) set_ctx(c, fl_ctx);

  // Every mask on busy ports, and a mask with lk_flush_valid low
  for (int mask = 0; mask < 9; mask++) begin
    longint f;
    int got[3];
    string how = mask == 8 ? "mask 7 with lk_flush_valid low" : $sformatf("mask %0d", mask);
    fl_wait_busy(0, 4);
    f = now_cycle() + 1;
    if (mask < 8) flush_nb(0, 3'(mask));
    else flush_quiet_nb(0, 3'b111);
    fl_load(0, 4, 50);
    wait_cycle(f);
    for (int k = 0; k < 3; k++) got[k] = fl_cancelled_on(k, f);
    $display("flush: %s in cycle %0d cancelled %0d/%0d/%0d lookups on ports 0/1/2", how, f,
             got[0], got[1], got[2]);
    if (mask == 8 && got[0] + got[1] + got[2] != 0) fl_fail("flush with lk_flush_valid low cancelled");
    if (mask == 8) continue;
    for (int k = 0; k < 3; k++) if (!mask[k] && got[k] != 0) fl_fail("unmasked port cancelled");
    if (mask != 0 && got[0] + got[1] + got[2] == 0)
      fl_fail($sformatf("stimulus: mask %0d found nothing to cancel", mask));
    fl_settle();
  end

  // Flushes in consecutive cycles on busy ports
  begin
    longint f;
    int prior = cancels;
    fl_wait_busy(0, 8);
    f = now_cycle() + 1;
    for (int k = 0; k < 8; k++) flush_at(0, 3'(1 + $urandom % 7), f + k);
    fl_load(0, 8, 50);
    wait_cycle(f + 4);
    fl_load(0, 8, 50);
    wait_cycle(f + 8);
    $display("flush: 8 flushes in consecutive cycles cancelled %0d lookups", cancels - prior);
    if (cancels == prior) fl_fail("stimulus: consecutive flushes cancelled nothing");
    fl_settle();
  end

  // A flush of an idle core while another core is busy
  if (NUM_CORES > 1) begin
    longint f;
    int prior = cancels;
    fl_wait_busy(0, 6);
    f = now_cycle() + 1;
    flush_nb(1, 3'b111);
    wait_cycle(f);
    if (cancels != prior) fl_fail("flush of an idle core cancelled lookups");
    fl_settle();
  end

  // Flushes of several cores in one cycle
  for (int trial = 0; trial < 4; trial++) begin
    longint f;
    int prior = cancels;
    for (int c = 0; c < n_cores; c++) fl_load(c, 4, 50);
    repeat (10) @(posedge clk);
    wait_cycle(cycle);
    f = now_cycle() + 1;
    for (int c = 0; c < n_cores; c++) flush_nb(c, trial == 0 ? 3'b111 : 3'(1 + $urandom % 7));
    for (int c = 0; c < n_cores; c++) fl_load(c, 4, 50);
    wait_cycle(f);
    $display("flush: %0d cores flushed in cycle %0d, %0d lookups cancelled", n_cores, f,
             cancels - prior);
    if (cancels == prior) fl_fail("stimulus: flush of several cores cancelled nothing");
    fl_settle();
  end

  // A flush while rst_n is low, then lookups at once after reset
  begin
    int s;
    fork
      do_reset(4);
      begin
        @(negedge clk);
        @(negedge clk);
        for (int c = 0; c < NUM_CORES; c++) flush_nb(c, 3'b111);
      end
    join
    set_ctx(0, fl_ctx);
    s = issue(1, fl_warm + 8);
    wait_seq(s);
    expect_end(s, 0, "lookup after a flush in reset");
  end
  $display("flush: masks %0d checks, %0d flushes, %0d pulses, %0d cancelled", fl_checks, flushes,
           flush_pulses, cancels);
endtask

static task automatic run_flush_test(string name, output bit found);
  found = 1;
  case (name)
    "flush_smoke": test_flush_smoke();
    "flush_offsets": test_flush_offsets();
    "flush_refetch": test_flush_refetch();
    "flush_masks": test_flush_masks();
    default: found = 0;
  endcase
endtask
