// Top-level tests

static bit [35:0] next_ipa_chunk = 36'h0010_0000_0;
static bit [35:0] next_pa_chunk = 36'h0020_0000_0;

// New 1 GiB chunks of guest-physical and host-physical space
static function automatic bit [47:0] new_ipa_chunk();
  bit [47:0] a = {next_ipa_chunk, 12'h000};
  next_ipa_chunk += 36'h4_0000;
  return a;
endfunction

static function automatic bit [47:0] new_pa_chunk();
  bit [47:0] a = {next_pa_chunk, 12'h000};
  next_pa_chunk += 36'h4_0000;
  return a;
endfunction

static function automatic ctx_t make_host(bit [11:0] asid);
  ctx_t c = '{default: 0};
  c.mode  = MODE_HOST;
  c.asid  = asid;
  c.hroot = build.new_host_root();
  return c;
endfunction

static function automatic ctx_t make_nested(bit [15:0] vmid, bit [11:0] pcid, bit [35:0] s2root = 0);
  ctx_t c = '{default: 0};
  c.mode   = MODE_NESTED;
  c.vmid   = vmid;
  c.pcid   = pcid;
  c.s2root = (s2root != 0) ? s2root : build.new_host_root();
  c.groot  = build.new_guest_root(1, c.s2root);
  return c;
endfunction

static function automatic ctx_t make_s2off(bit [15:0] vmid, bit [11:0] pcid);
  ctx_t c = '{default: 0};
  c.mode  = MODE_S2OFF;
  c.vmid  = vmid;
  c.pcid  = pcid;
  c.groot = build.new_guest_root(0, 0);
  return c;
endfunction

static function automatic bit [47:0] size_mask(bit [1:0] size);
  return size == SIZE_1G ? 48'h3FFF_FFFF : (size == SIZE_2M ? 48'h1F_FFFF : 48'hFFF);
endfunction

// Map one VA in any mode. In nested mode the stage-2 page that holds the
// final IPA is mapped at its own size.
static function automatic void map_va(ctx_t c, bit [47:0] va, bit [47:0] ipa, bit [47:0] pa,
                               bit [1:0] gsize, bit [1:0] s2size, gattr_t g, hattr_t h);
  bit [47:0] gbase = va & ~size_mask(gsize);
  bit [47:0] final_ipa = (ipa & ~size_mask(gsize)) | (va & size_mask(gsize));
  case (c.mode)
    MODE_HOST:  build.host_map(c.hroot, gbase, pa & ~size_mask(gsize), gsize, h);
    MODE_S2OFF: build.guest_map(0, 0, c.groot, gbase, pa & ~size_mask(gsize), gsize, g);
    default: begin
      build.guest_map(1, c.s2root, c.groot, gbase, ipa & ~size_mask(gsize), gsize, g);
      build.host_map(c.s2root, final_ipa & ~size_mask(s2size), pa & ~size_mask(s2size), s2size, h);
    end
  endcase
endfunction

// Stage-2 mapping of one more IPA page
static function automatic void map_s2(ctx_t c, bit [47:0] ipa, bit [47:0] pa, bit [1:0] s2size, hattr_t h);
  build.host_map(c.s2root, ipa & ~size_mask(s2size), pa & ~size_mask(s2size), s2size, h);
endfunction

static function automatic bit [47:0] guest_leaf_addr(ctx_t c, bit [47:0] va, int level);
  return build.guest_slot(c.mode == MODE_NESTED, c.s2root, c.groot, va, level, 0);
endfunction

// Expect a status and cause from a finished lookup
static function automatic void expect_rsp(int seq, bit [1:0] status, bit [3:0] cause, string what);
  rsp_t r;
  if (!seq_rsp.exists(seq)) begin
    fail($sformatf("%s: no response", what));
    return;
  end
  r = seq_rsp[seq];
  if (r.status != status || (status != STATUS_OK && r.cause != cause))
    fail($sformatf(
         "%s: got %s, expected status %0d cause %s", what, rsp_str(r), status, cause_name(cause)));
endfunction

static function automatic bit [1:0] now_status(ctx_t c, bit [47:0] va, bit [1:0] acc, bit user,
                                        output bit [3:0] cause);
  rsp_t r = model.expect_now(c, va, acc, user);
  cause = r.cause;
  return r.status;
endfunction

// Issue every access type and privilege on one core and wait
static task automatic sweep_access(int core, bit [47:0] va);
  int s[$];
  s.push_back(issue(3 * core, va, 0, 0));
  s.push_back(issue(3 * core, va, 0, 1));
  s.push_back(issue(3 * core + 1, va, 0, 0));
  s.push_back(issue(3 * core + 2, va, 0, 1));
  s.push_back(issue(3 * core + 1, va, 1, 1));
  s.push_back(issue(3 * core + 2, va, 1, 0));
  foreach (s[i]) wait_seq(s[i]);
endtask

// Several lookups of one VA on one port, each must return OK
static task automatic expect_ok(int port, bit [47:0] va, bit write, bit user, string what);
  int s = issue(port, va, write, user);
  wait_seq(s);
  expect_rsp(s, STATUS_OK, CAUSE_NONE, what);
endtask

static task automatic expect_fault(int port, bit [47:0] va, bit write, bit user, bit [3:0] cause,
                            string what);
  int s = issue(port, va, write, user);
  wait_seq(s);
  expect_rsp(s, STATUS_FAULT, cause, what);
endtask

// Smoke: one page in each mode
static task automatic test_smoke();
  ctx_t h = make_host(1);
  ctx_t n = make_nested(2, 1);
  ctx_t s = make_s2off(3, 1);
  bit [47:0] va = 48'h0000_1234_5000;
  map_va(h, va, 0, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
  map_va(n, va, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
  map_va(s, va, 0, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
  $display("smoke: host native");
  set_ctx(0, h);
  expect_ok(1, va + 48'h10, 0, 0, "host load");
  expect_ok(1, va + 48'h18, 0, 0, "host load hit");
  expect_ok(2, va + 48'h20, 1, 0, "host store");
  expect_ok(0, va + 48'h30, 0, 0, "host fetch");
  $display("smoke: guest nested");
  set_ctx(0, n);
  expect_ok(1, va + 48'h10, 0, 0, "nested load");
  expect_ok(2, va + 48'h20, 1, 0, "nested store");
  expect_ok(0, va + 48'h30, 0, 1, "nested user fetch");
  $display("smoke: guest with stage 2 off");
  set_ctx(0, s);
  expect_ok(1, va + 48'h10, 0, 0, "s2off load");
  expect_ok(2, va + 48'h20, 1, 0, "s2off store");
  expect_ok(0, va + 48'h30, 0, 0, "s2off fetch");
endtask

// Main path: every mode, every page size on both stages, every access
static task automatic test_modes();
  ctx_t ctxs[3];
  bit [47:0] va;
  int core;
  ctxs[0] = make_host(11);
  ctxs[1] = make_nested(12, 21);
  ctxs[2] = make_s2off(13, 22);
  for (int m = 0; m < 3; m++) begin
    core = m % NUM_CORES;
    for (int gs = 0; gs < 3; gs++) begin
      for (int ss = 0; ss < 3; ss++) begin
        bit [47:0] ipa = new_ipa_chunk();
        bit [47:0] pa = new_pa_chunk();
        gattr_t g = build.gattr(1, 1, 0, (gs == 1), (ss == 2), (ss == 1));
        hattr_t h = build.hattr(1, 1, 1, 1, 0, (ss == 0) ? MT_WB : MT_WC);
        if (ctxs[m].mode != MODE_NESTED && ss > 0) continue;
        va  = {4'd0, 4'(m), 4'(gs), 4'(ss), 32'h0} | 48'h0000_4000_0000;
        ipa = ipa + 48'h0000_0012_3000;
        pa  = pa + 48'h0000_0045_6000;
        map_va(ctxs[m], va, ipa, pa, 2'(gs), 2'(ss), g, h);
        // A second access in the same guest page, on another stage-2 page
        if (ctxs[m].mode == MODE_NESTED && ss < gs) begin
          bit [47:0] va2 = va + ((gs == 2) ? 48'h0123_4000 : 48'h0004_5000);
          bit [47:0] ipa2 = (ipa & ~size_mask(2'(gs))) | (va2 & size_mask(2'(gs)));
          map_s2(ctxs[m], ipa2, pa + 48'h0100_0000, 2'(ss), h);
        end
      end
    end
  end
  for (int m = 0; m < 3; m++) begin
    core = m % NUM_CORES;
    $display("modes: mode %0d on core %0d", ctxs[m].mode, core);
    set_ctx(core, ctxs[m]);
    for (int gs = 0; gs < 3; gs++)
    for (int ss = 0; ss < 3; ss++) begin
      if (ctxs[m].mode != MODE_NESTED && ss > 0) continue;
      va = {4'd0, 4'(m), 4'(gs), 4'(ss), 32'h0} | 48'h0000_4000_0000;
      sweep_access(core, va + 48'h0000_0000_0ABC);
      sweep_access(core, va + 48'h0000_0000_0ABC);
      if (ctxs[m].mode == MODE_NESTED && ss < gs)
        sweep_access(core, va + ((gs == 2) ? 48'h0123_4000 : 48'h0004_5000) + 48'h0008);
      expect_ok(3 * core + 1, va + 48'h0000_0000_0F00, 0, 0, $sformatf(
                "mode %0d gsize %0d s2size %0d load", m, gs, ss));
    end
  end
  wait_idle();
endtask

// 1 GiB guest page backed by 4 KiB host pages
static task automatic test_1g_over_4k();
  ctx_t n = make_nested(31, 5);
  bit [47:0] va = 48'h0000_C000_0000;
  bit [47:0] ipa = new_ipa_chunk();
  bit [47:0] pa = new_pa_chunk();
  bit [47:0] offs[8];
  for (int i = 0; i < 8; i++) offs[i] = {18'd0, $urandom} & 48'h3FFF_F000;
  build.guest_map(1, n.s2root, n.groot, va, ipa, SIZE_1G, build.gattr());
  for (int i = 0; i < 8; i++)
    map_s2(n, ipa + offs[i], pa + {offs[i][29:12] ^ 18'h2AAAA, 12'h000}, SIZE_4K, build.hattr());
  set_ctx(0, n);
  $display("1g_over_4k: eight 4 KiB fragments of one 1 GiB guest page");
  for (int i = 0; i < 8; i++) begin
    expect_ok(1, va + offs[i] + 48'h123, 0, 0, "fragment load");
    expect_ok(2, va + offs[i] + 48'h456, 1, 0, "fragment store");
    if (seq_rsp[next_seq-1].size != SIZE_4K)
      fail("1 GiB guest page over 4 KiB host pages must give 4 KiB entries");
  end

  // Remap the guest page and INVLPG one address in it
  $display("1g_over_4k: remap the guest page and INVLPG one address");
  mem.log_edits = 1;
  begin
    bit [47:0] ipa_new = new_ipa_chunk();
    for (int i = 0; i < 8; i++)
    map_s2(n, ipa_new + offs[i], pa + {offs[i][29:12] ^ 18'h15555, 12'h000}, SIZE_4K,
           build.hattr());
    build.guest_map(1, n.s2root, n.groot, va, ipa_new, SIZE_1G, build.gattr());
  end
  invalidate(0, INV_GUEST_VA, va + offs[3], n.pcid, n.vmid);
  for (int i = 0; i < 8; i++) expect_ok(1, va + offs[i] + 48'h789, 0, 0, "fragment after INVLPG");
endtask

// Fault cases, collected and then run together
static int fc_seq[$];
static bit [3:0] fc_cause[$];
static bit [1:0] fc_status[$];
static string fc_name[$];

static function automatic void fault_case(int core, bit [47:0] va, bit [1:0] acc, bit user,
                                   bit [1:0] status, bit [3:0] cause, string what);
  int port = 3 * core + (acc == ACC_FETCH ? 0 : 1 + ($urandom % 2));
  fc_seq.push_back(issue(port, va, acc == ACC_STORE, user));
  fc_cause.push_back(cause);
  fc_status.push_back(status);
  fc_name.push_back(what);
endfunction

static task automatic run_fault_cases();
  foreach (fc_seq[i]) wait_seq(fc_seq[i]);
  foreach (fc_seq[i]) expect_rsp(fc_seq[i], fc_status[i], fc_cause[i], fc_name[i]);
  fc_seq.delete();
  fc_cause.delete();
  fc_status.delete();
  fc_name.delete();
endtask

static function automatic bit [47:0] region(int k);
  return {6'd0, 12'(k), 30'd0};
endfunction

// Every fault cause in each mode; faulting walks must write nothing
static task automatic test_faults();
  ctx_t n = make_nested(40, 1);
  ctx_t h = make_host(41);
  ctx_t s = make_s2off(42, 2);
  ctx_t bad;
  int cn = 0;
  int ch = (NUM_CORES > 1) ? 1 : 0;
  bit [47:0] a;
  bit [47:0] ipa;
  bit [63:0] d;
  hattr_t hx;
  build.table_a  = 1;
  build.table_af = 1;

  // Guest nested tables
  $display("faults: building guest nested cases");
  for (int k = 1; k <= 24; k++) begin
    gattr_t g = build.gattr(1, 1, 0, 0, 0, 0, 0, 0);
    bit [1:0] gs = (k == 5) ? SIZE_1G : ((k == 6) ? SIZE_2M : SIZE_4K);
    if (k == 7 || k == 23) g.us = 0;
    if (k == 8) g.rw = 0;
    if (k == 9) g.nx = 1;
    ipa = new_ipa_chunk();
    build.guest_map(1, n.s2root, n.groot, region(k), ipa, gs, g);
    if (k != 13 && k != 23)
      map_s2(n, ipa, new_pa_chunk(), SIZE_4K, build.hattr(k != 16, k != 14, k != 15, 1, 0, MT_WB, 1
             ));
  end
  // Reserved encodings in guest leaves
  a = guest_leaf_addr(n, region(3), 3);
  build.set_word(a, mem.peek(a) | (64'd1 << 49), FMT_GUEST);
  a = guest_leaf_addr(n, region(5), 1);
  build.set_word(a, mem.peek(a) | (64'd1 << 13), FMT_GUEST);
  a = guest_leaf_addr(n, region(6), 2);
  build.set_word(a, mem.peek(a) | (64'd1 << 20), FMT_GUEST);
  // PS at level 0
  a = build.guest_slot(1, n.s2root, n.groot, 48'h7F80_0000_0000, 0, 1);
  build.set_word(a, 64'h0000_0001_0000_0083, FMT_GUEST);
  // Stage-2 reserved encodings on the final IPA
  begin
    bit [47:0] fipa;
    fipa = {mem.peek(guest_leaf_addr(n, region(17), 3)) [47:12], 12'h000};
    a = build.host_slot(n.s2root, fipa, 3, 0);
    build.set_word(a, mem.peek(a) | (64'd5 << HD_MT_LSB), FMT_HOST);
    fipa = {mem.peek(guest_leaf_addr(n, region(18), 3)) [47:12], 12'h000};
    a = build.host_slot(n.s2root, fipa, 3, 0);
    build.set_word(a, mem.peek(a) | (64'd1 << 11), FMT_HOST);
    fipa = {mem.peek(guest_leaf_addr(n, region(19), 3)) [47:12], 12'h000};
    a = build.host_slot(n.s2root, fipa, 3, 0);
    build.set_word(a, mem.peek(a) & ~(64'd1 << HD_TABLE), FMT_HOST);
    fipa = {mem.peek(guest_leaf_addr(n, region(20), 3)) [47:12], 12'h000};
    a = build.host_slot(n.s2root, fipa, 3, 0);
    build.set_word(a, mem.peek(a) | (64'd1 << 52), FMT_HOST);
  end
  // Guest table page without stage-2 read, and without stage-2 write for the A update
  begin
    bit [47:0] tipa;
    tipa = build.guest_slot_ipa(1, n.s2root, n.groot, region(21), 3);
    map_s2(n, tipa, build.s2_translate(n.s2root, tipa), SIZE_4K, build.hattr(0, 0, 0, 0, 0, MT_WB, 1
           ));
    tipa = build.guest_slot_ipa(1, n.s2root, n.groot, region(22), 3);
    map_s2(n, tipa, build.s2_translate(n.s2root, tipa), SIZE_4K, build.hattr(1, 0, 0, 0, 0, MT_WB, 1
           ));
  end
  // Guest root not mapped by stage 2
  bad = n;
  bad.groot = 36'h0000_9999_9;
  // Non-leaf R/W clear
  a = build.guest_slot(1, n.s2root, n.groot, region(24), 2, 0);
  build.set_word(a, mem.peek(a) & ~(64'd1 << GD_RW), FMT_GUEST);

  set_ctx(cn, n);
  $display("faults: guest nested");
  fault_case(cn, 48'h8000_0000_0000, ACC_LOAD, 0, STATUS_FAULT, CAUSE_NOT_PRESENT,
             "guest level 0 not present");
  fault_case(cn, region(1) + 48'h1000, ACC_LOAD, 0, STATUS_FAULT, CAUSE_NOT_PRESENT,
             "guest level 3 not present");
  fault_case(cn, region(2) + 48'h0020_0000, ACC_LOAD, 0, STATUS_FAULT, CAUSE_NOT_PRESENT,
             "guest level 2 not present");
  fault_case(cn, region(3), ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED, "guest bits 51:48");
  fault_case(cn, 48'h7F80_0000_0000, ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED,
             "guest PS at level 0");
  fault_case(cn, region(5) + 48'h123, ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED,
             "guest 1 GiB leaf bit 13");
  fault_case(cn, region(6) + 48'h123, ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED,
             "guest 2 MiB leaf bit 20");
  fault_case(cn, region(7), ACC_LOAD, 1, STATUS_FAULT, CAUSE_PERM_USER,
             "guest user on supervisor page");
  fault_case(cn, region(8), ACC_STORE, 0, STATUS_FAULT, CAUSE_PERM_WRITE,
             "guest store to read-only page");
  fault_case(cn, region(9), ACC_FETCH, 0, STATUS_FAULT, CAUSE_PERM_EXEC,
             "guest fetch from NX page");
  fault_case(cn, region(13), ACC_LOAD, 0, STATUS_FAULT, CAUSE_NOT_PRESENT, "final IPA not mapped");
  fault_case(cn, region(14), ACC_STORE, 0, STATUS_FAULT, CAUSE_PERM_WRITE, "stage-2 write");
  fault_case(cn, region(15), ACC_FETCH, 0, STATUS_FAULT, CAUSE_PERM_EXEC, "stage-2 execute");
  fault_case(cn, region(16), ACC_LOAD, 0, STATUS_FAULT, CAUSE_PERM_READ, "stage-2 read");
  fault_case(cn, region(17), ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED, "stage-2 memory type 5");
  fault_case(cn, region(18), ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED, "stage-2 bit 11");
  fault_case(cn, region(19), ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED, "stage-2 level-3 block");
  fault_case(cn, region(20), ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED, "stage-2 bit 52");
  fault_case(cn, region(21), ACC_LOAD, 0, STATUS_FAULT, CAUSE_PERM_READ,
             "guest table page without stage-2 read");
  fault_case(cn, region(22), ACC_LOAD, 0, STATUS_FAULT, CAUSE_PERM_WRITE,
             "A update without stage-2 write");
  fault_case(cn, region(23), ACC_LOAD, 1, STATUS_FAULT, CAUSE_PERM_USER,
             "stage-1 fault ahead of final IPA fault");
  fault_case(cn, region(24), ACC_STORE, 0, STATUS_FAULT, CAUSE_PERM_WRITE, "R/W clear at level 2");
  run_fault_cases();
  set_ctx(cn, bad);
  fault_case(cn, region(1), ACC_LOAD, 0, STATUS_FAULT, CAUSE_NOT_PRESENT,
             "guest root not mapped by stage 2");
  run_fault_cases();

  // Host native
  $display("faults: host native");
  for (int k = 1; k <= 12; k++) begin
    hattr_t hh = build.hattr(1, 1, 1, 1, 0, MT_WB, 0);
    bit [1:0] hs = (k == 7) ? SIZE_1G : ((k == 8) ? SIZE_2M : SIZE_4K);
    if (k == 9) hh.u = 0;
    if (k == 10) hh.w = 0;
    if (k == 11) hh.x = 0;
    if (k == 12) hh.r = 0;
    if (k == 6) hh.mt = 3'd6;
    build.host_map(h.hroot, region(k), new_pa_chunk(), hs, hh);
  end
  a = build.host_slot(h.hroot, region(3), 3, 0);
  build.set_word(a, mem.peek(a) | (64'd1 << 11), FMT_HOST);
  a = build.host_slot(h.hroot, region(4), 3, 0);
  build.set_word(a, mem.peek(a) | (64'd1 << 63), FMT_HOST);
  a = build.host_slot(h.hroot, region(5), 3, 0);
  build.set_word(a, mem.peek(a) & ~(64'd1 << HD_TABLE), FMT_HOST);
  a = build.host_slot(h.hroot, region(7), 1, 0);
  build.set_word(a, mem.peek(a) | (64'd1 << 12), FMT_HOST);
  a = build.host_slot(h.hroot, region(8), 2, 0);
  build.set_word(a, mem.peek(a) | (64'd1 << 20), FMT_HOST);
  a = build.host_slot(h.hroot, 48'h7F80_0000_0000, 0, 1);
  build.set_word(a, 64'h0000_0001_0000_0011, FMT_HOST);
  set_ctx(ch, h);
  fault_case(ch, 48'h8000_0000_0000, ACC_LOAD, 0, STATUS_FAULT, CAUSE_NOT_PRESENT,
             "host level 0 not present");
  fault_case(ch, region(1) + 48'h1000, ACC_LOAD, 0, STATUS_FAULT, CAUSE_NOT_PRESENT,
             "host level 3 not present");
  fault_case(ch, region(3), ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED, "host bit 11");
  fault_case(ch, region(4), ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED, "host bit 63");
  fault_case(ch, region(5), ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED, "host level-3 block");
  fault_case(ch, region(6), ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED, "host memory type 6");
  fault_case(ch, region(7), ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED,
             "host 1 GiB block address bit 12");
  fault_case(ch, region(8), ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED,
             "host 2 MiB block address bit 20");
  fault_case(ch, 48'h7F80_0000_0000, ACC_LOAD, 0, STATUS_FAULT, CAUSE_RESERVED,
             "host block at level 0");
  fault_case(ch, region(9), ACC_LOAD, 1, STATUS_FAULT, CAUSE_PERM_USER, "host user");
  fault_case(ch, region(10), ACC_STORE, 0, STATUS_FAULT, CAUSE_PERM_WRITE, "host write");
  fault_case(ch, region(11), ACC_FETCH, 0, STATUS_FAULT, CAUSE_PERM_EXEC, "host execute");
  fault_case(ch, region(12), ACC_LOAD, 0, STATUS_FAULT, CAUSE_PERM_READ, "host read");
  run_fault_cases();

  // Stage 2 off
  $display("faults: guest with stage 2 off");
  build.guest_map(0, 0, s.groot, region(1), new_pa_chunk(), SIZE_2M, build.gattr(1, 0, 1));
  set_ctx(cn, s);
  fault_case(cn, region(1) + 48'h0020_0000, ACC_LOAD, 0, STATUS_FAULT, CAUSE_NOT_PRESENT,
             "s2off not present");
  fault_case(cn, region(1), ACC_LOAD, 1, STATUS_FAULT, CAUSE_PERM_USER, "s2off user");
  fault_case(cn, region(1), ACC_FETCH, 0, STATUS_FAULT, CAUSE_PERM_EXEC, "s2off execute");
  run_fault_cases();

  // No attempt that found a fault may write
  wait_idle();
  if (u_mem.writes != 0)
    fail($sformatf("%0d AXI writes during a phase in which every lookup faulted", u_mem.writes));
  else $display("faults: no writes by faulting walks");

  // Supervisor access to a user page, then the leaves set A
  $display("faults: passing accesses set A and AF");
  expect_ok(3 * cn + 1, region(1) + 48'h10, 0, 0, "s2off supervisor load");
  set_ctx(cn, n);
  expect_ok(3 * cn + 1, region(10), 0, 1, "nested user load");
  if ((mem.peek(guest_leaf_addr(n, region(10), 3)) & 64'h20) == 0)
    fail("guest leaf A not set after a load");
endtask

static function automatic bit [31:0] ras_count_addr(int class_index);
  return REG_COUNT_BASE + 12'(4 * class_index);
endfunction

static task automatic expect_ras(int class_index, int min_count, string what);
  bit [31:0] v;
  reg_read(12'(ras_count_addr(class_index)), v);
  if (v < min_count)
    fail($sformatf("%s: COUNT%0d is %0d, expected at least %0d", what, class_index, v, min_count));
  reg_read(REG_IRQ_STATUS, v);
  if (!v[class_index]) fail($sformatf("%s: IRQ_STATUS bit %0d not set", what, class_index));
endtask

static task automatic clear_ras();
  reg_write(REG_ERRLOG_CLEAR, 1);
  reg_write(REG_IRQ_STATUS, 32'hFF);
  for (int k = 0; k < 8; k++) reg_write(12'(ras_count_addr(k)), 0);
endtask

static function automatic bit [47:0] s2_leaf_of(ctx_t c, bit [47:0] ipa);
  return build.host_slot(c.s2root, ipa, 3, 0);
endfunction

// A, D and AF updates, lost pairs, edits between pairs, retries and no exclusive support
static task automatic test_ad_update();
  ctx_t n = make_nested(50, 3);
  bit [47:0] va = region(1) + 48'h0000_0000_5000;
  bit [47:0] ipa = new_ipa_chunk() + 48'h7000;
  bit [47:0] leaf;
  bit [47:0] tipa;
  int s;
  map_va(n, va, ipa, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
  set_ctx(0, n);

  $display("ad_update: load sets A on every level and AF on every stage-2 leaf used");
  expect_ok(1, va, 0, 0, "first load");
  for (int lv = 0; lv < 4; lv++) begin
    bit [47:0] slot = guest_leaf_addr(n, va, lv);
    if (!mem.peek(slot) [GD_A]) fail($sformatf("guest level %0d A not set", lv));
    tipa = build.guest_slot_ipa(1, n.s2root, n.groot, va, lv);
    if (!mem.peek(s2_leaf_of(n, tipa)) [HD_AF])
      fail($sformatf("AF of the stage-2 leaf of guest table %0d not set", lv));
  end
  if (!mem.peek(s2_leaf_of(n, ipa)) [HD_AF]) fail("AF of the final stage-2 leaf not set");
  leaf = guest_leaf_addr(n, va, 3);
  if (mem.peek(leaf) [GD_D]) fail("D set by a load");
  $display("ad_update: store after load walks again and sets D");
  expect_ok(2, va + 8, 1, 0, "store after load");
  if (!mem.peek(leaf) [GD_D]) fail("D not set by a store");

  $display("ad_update: lost exclusive pairs are retried");
  mem.break_percent = 50;
  for (int k = 0; k < 6; k++) begin
    bit [47:0] v2 = region(2 + k) + 48'h3000;
    map_va(n, v2, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
    expect_ok(2, v2, 1, 0, "store with lost pairs");
  end
  mem.break_percent = 0;
  begin
    int lost = 0;
    foreach (mem.wlog[i]) if (mem.wlog[i].resp == AXI_OKAY) lost++;
    if (lost == 0) fail("no exclusive write lost its pair, the retry path was not exercised");
    else $display("ad_update: %0d exclusive writes answered OKAY and retried", lost);
  end

  $display("ad_update: table edit between update pairs");
  mem.log_edits = 1;
  begin
    bit [47:0] v3 = region(10) + 48'h9000;
    map_va(n, v3, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
    mem.trig_pa = guest_leaf_addr(n, v3, 3);
    mem.trig_value = 0;
    mem.trig_format = FMT_GUEST;
    mem.trig_armed = 1;
    s = issue(2, v3, 1, 0);
    wait_seq(s);
    if (mem.trig_fired != 1) fail("edit between pairs did not happen");
    expect_rsp(s, STATUS_FAULT, CAUSE_NOT_PRESENT, "walk restarted by an edit between pairs");
    if (mem.peek(
            guest_leaf_addr(n, v3, 2)
        ) [GD_A] == 0 && mem.peek(
            s2_leaf_of(n, build.guest_slot_ipa(1, n.s2root, n.groot, v3, 3))
        ) [HD_AF] == 0)
      fail("no completed pair of the first attempt left its bit set");
  end

  $display("ad_update: retries exhausted");
  clear_ras();
  reg_write(REG_RETRY_LIMIT, 2);
  mem.break_percent = 100;
  model.allow_retry = 1;
  begin
    bit [47:0] v4 = region(11) + 48'h1000;
    map_va(n, v4, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
    s = issue(1, v4, 0, 0);
    wait_seq(s);
    expect_rsp(s, STATUS_ERROR, CAUSE_RETRY, "update retries exhausted");
    mem.break_percent = 0;
    model.allow_retry = 0;
    expect_ras(RAS_UPDATE, 1, "retries exhausted");
    expect_ok(1, v4, 0, 0, "same page once exclusivity holds");
  end
  reg_write(REG_RETRY_LIMIT, RESET_RETRY_LIMIT);

  $display("ad_update: memory without exclusive support");
  clear_ras();
  mem.no_excl = 1;
  model.allow_no_excl = 1;
  begin
    bit [47:0] v5 = region(12) + 48'h1000;
    map_va(n, v5, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
    s = issue(1, v5, 0, 0);
    wait_seq(s);
    expect_rsp(s, STATUS_ERROR, CAUSE_NO_EXCL, "exclusive read answered OKAY");
    mem.no_excl = 0;
    model.allow_no_excl = 0;
    expect_ras(RAS_UPDATE, 1, "no exclusive support");
    expect_ok(1, v5, 0, 0, "same page with exclusive support");
  end
endtask

// SLVERR and DECERR on walk reads and exclusive accesses
static task automatic test_poison();
  ctx_t n = make_nested(51, 4);
  bit [47:0] va[4];
  bit [47:0] ipa[4];
  bit [47:0] bad[4];
  int s[4];
  bit [31:0] info, lo, hi;
  build.table_a  = 1;
  build.table_af = 1;
  for (int k = 0; k < 4; k++) begin
    va[k]  = region(1 + k) + 48'h2000;
    ipa[k] = new_ipa_chunk() + 48'h4000;
    map_va(n, va[k], ipa[k], new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
           1, 1, 0, 0, 0, 0, k != 2, 0), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  end
  bad[0] = guest_leaf_addr(n, va[0], 3);
  bad[1] = s2_leaf_of(n, ipa[1]);
  bad[2] = guest_leaf_addr(n, va[2], 3);
  bad[3] = guest_leaf_addr(n, va[3], 1);
  mem.poison[bad[0][47:3]] = AXI_SLVERR;
  mem.poison[bad[1][47:3]] = AXI_DECERR;
  mem.xpoison[bad[2][47:3]] = AXI_SLVERR;
  mem.poison[bad[3][47:3]] = AXI_DECERR;
  set_ctx(0, n);
  clear_ras();
  model.allow_bus_error = 1;
  $display(
      "poison: guest leaf SLVERR, stage-2 leaf DECERR, exclusive read SLVERR, guest level 1 DECERR");
  for (int k = 0; k < 4; k++) begin
    s[k] = issue(1, va[k], 0, 0);
    wait_seq(s[k]);
    expect_rsp(s[k], STATUS_ERROR, CAUSE_BUS_ERROR, $sformatf("poisoned access %0d", k));
  end
  expect_ras(RAS_POISON, 4, "poisoned reads");
  reg_read(REG_ERRLOG_INFO, info);
  reg_read(REG_ERRLOG_ADDR_LO, lo);
  reg_read(REG_ERRLOG_ADDR_HI, hi);
  if (!info[0] || info[6:4] != RAS_POISON)
    fail($sformatf("error log %h does not hold the poisoned read", info));
  if ({hi[15:0], lo} != bad[0])
    fail($sformatf("error log address %h, expected %h", {hi[15:0], lo}, bad[0]));
  if (!info[1]) fail("error log overflow not set after four events");

  // Nothing from the poisoned walks was kept
  $display("poison: clear the poison and walk again");
  mem.poison.delete();
  mem.xpoison.delete();
  model.allow_bus_error = 0;
  for (int k = 0; k < 4; k++) expect_ok(1, va[k], 0, 0, "after poison cleared");
  reg_write(REG_ERRLOG_CLEAR, 1);
  reg_read(REG_ERRLOG_INFO, info);
  if (info[0]) fail("error log still valid after ERRLOG_CLEAR");
endtask

// Walk timeout on stuck memory, and the late response discarded
static task automatic test_timeout();
  ctx_t n = make_nested(52, 5);
  bit [47:0] va = region(1) + 48'h6000;
  bit [47:0] va2 = region(2) + 48'h6000;
  bit [47:0] leaf;
  int s;
  build.table_a  = 1;
  build.table_af = 1;
  map_va(n, va, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  map_va(n, va2, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  leaf = guest_leaf_addr(n, va, 3);
  set_ctx(0, n);
  clear_ras();
  reg_write(REG_WALK_TIMEOUT, 2000);
  mem.stall[leaf[47:3]] = 8000;
  model.allow_timeout   = 1;
  model.slow_memory     = 0;
  $display("timeout: guest leaf read stalled for 8000 cycles, limit 2000");
  s = issue(1, va, 0, 0);
  wait_seq(s);
  expect_rsp(s, STATUS_ERROR, CAUSE_TIMEOUT, "stuck walk");
  if (seq_latency[s] < 2000 || seq_latency[s] > 3000)
    fail($sformatf("timeout error after %0d cycles with a limit of 2000", seq_latency[s]));
  model.allow_timeout = 0;
  model.slow_memory = 1;
  expect_ras(RAS_TIMEOUT, 1, "walk timeout");

  // Other walks go on while the late read is outstanding
  expect_ok(2, va2, 0, 0, "other page during the late read");
  repeat (8200) @(posedge clk);
  mem.stall.delete();
  expect_ok(1, va, 0, 0, "same page after the late response");

  $display("timeout: limit 0 disables the timeout");
  reg_write(REG_WALK_TIMEOUT, 0);
  map_va(n, va2 + 48'h1000, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  mem.stall[guest_leaf_addr(n, va2+48'h1000, 3)>>3] = 2500;
  expect_ok(1, va2 + 48'h1000, 0, 0, "slow walk with the timeout disabled");
  mem.stall.delete();
  reg_write(REG_WALK_TIMEOUT, RESET_WALK_TIMEOUT);
endtask

// Every invalidation type removes what it covers
static task automatic remap_check(int core, ctx_t c, bit [47:0] va, bit [47:0] new_pa, string what);
  int s = issue(3 * core + 1, va, 0, 0);
  wait_seq(s);
  expect_rsp(s, STATUS_OK, CAUSE_NONE, what);
  if (seq_rsp.exists(s) && seq_rsp[s].pa != (new_pa | va[11:0]))
    fail($sformatf("%s: PA %h, expected the new mapping %h", what, seq_rsp[s].pa, new_pa | va[11:0]
         ));
endtask

static task automatic test_inv_types();
  ctx_t n = make_nested(60, 6);
  ctx_t o = make_s2off(61, 7);
  ctx_t h = make_host(62);
  int   c0 = 0;
  int   c1 = (NUM_CORES > 1) ? 1 : 0;
  bit [47:0] va, ipa, pa1, pa2;
  bit [3:0] kinds[10] = '{
      INV_GUEST_VA,
      INV_GUEST_PCID,
      INV_GUEST_GLOBAL,
      INV_GUEST_ALL,
      INV_HOST_VA,
      INV_HOST_ASID,
      INV_S2_IPA,
      INV_S2_VMID,
      INV_GUEST_VA,
      INV_GUEST_PCID
  };
  mem.log_edits = 1;
  for (int k = 0; k < 10; k++) begin
    ctx_t c = (kinds[k] == INV_HOST_VA || kinds[k] == INV_HOST_ASID) ? h : ((k >= 8) ? o : n);
    bit   glob = (kinds[k] == INV_GUEST_GLOBAL);
    va  = region(1 + k) + 48'h0000_0012_3000;
    ipa = new_ipa_chunk() + 48'h5000;
    pa1 = new_pa_chunk() + 48'h7000;
    pa2 = new_pa_chunk() + 48'h8000;
    $display("inv_types: type %0d in mode %0d", kinds[k], c.mode);
    map_va(c, va, ipa, pa1, SIZE_4K, SIZE_4K, build.gattr(1, 1, 0, glob), build.hattr(
           1, 1, 1, 1, glob));
    set_ctx(c0, c);
    set_ctx(c1, c);
    expect_ok(3 * c0 + 1, va, 0, 0, "warm core 0");
    expect_ok(3 * c1 + 1, va, 0, 0, "warm core 1");
    expect_ok(3 * c0 + 1, va, 0, 0, "hit core 0");

    // Edit the mapping the type is meant for
    if (kinds[k] == INV_S2_IPA || kinds[k] == INV_S2_VMID)
      map_s2(c, ipa, pa2, SIZE_4K, build.hattr());
    else if (c.mode == MODE_NESTED) begin
      bit [47:0] ipa2;
      ipa2 = new_ipa_chunk() + 48'h5000;
      map_s2(c, ipa2, pa2, SIZE_4K, build.hattr());
      build.guest_map(1, c.s2root, c.groot, va, ipa2, SIZE_4K, build.gattr(1, 1, 0, glob));
    end else
      map_va(c, va, ipa, pa2, SIZE_4K, SIZE_4K, build.gattr(1, 1, 0, glob), build.hattr(
             1, 1, 1, 1, glob));
    invalidate(c1, kinds[k], (kinds[k] == INV_S2_IPA) ? ipa : va, ctx_tagid(c), c.vmid);
    remap_check(c0, c, va, pa2 & ~48'hFFF, "core 0 after the invalidation");
    remap_check(c1, c, va, pa2 & ~48'hFFF, "core 1 after the invalidation");
  end

  $display("inv_types: reserved type codes");
  clear_ras();
  for (int k = 8; k < 16; k++) invalidate(c0, 4'(k), 48'h1234_5000, 0, 0);
  expect_ras(RAS_INV_TYPE, 8, "reserved invalidation types");
endtask

// Load and store to one fresh page in one cycle on the two data ports
static task automatic test_merge_ld_st();
  ctx_t n = make_nested(70, 1);
  int s0, s1;
  int c = 0;
  set_ctx(c, n);
  for (int k = 0; k < 8; k++) begin
    bit [47:0] va = region(1 + k) + 48'h4000;
    gattr_t g = build.gattr(k != 5, (k % 2) == 0, 0);
    map_va(n, va, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, g, build.hattr());
  end
  $display("merge_ld_st: same-cycle load and store, user and supervisor mixes");
  for (int k = 0; k < 8; k++) begin
    bit [47:0] va = region(1 + k) + 48'h4000;
    bit u0 = (k >= 2 && k < 4);
    bit u1 = (k >= 4);
    s0 = issue(3 * c + 1, va + 48'h8, 0, u0);
    s1 = issue(3 * c + 2, va + 48'h10, 1, u1);
    wait_seq(s0);
    wait_seq(s1);
  end
endtask

// User and supervisor lookups of one fresh page merged
static task automatic test_merge_user_sup();
  ctx_t n = make_nested(71, 1);
  int s0, s1;
  set_ctx(0, n);
  for (int k = 0; k < 6; k++)
    map_va(n, region(1 + k), new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
           k < 3, (k % 2) == 1, 0), build.hattr());
  $display("merge_user_sup: user and supervisor loads and stores of one page in one cycle");
  for (int k = 0; k < 6; k++) begin
    s0 = issue(1, region(1 + k) + 48'h40, k >= 3, 1);
    s1 = issue(2, region(1 + k) + 48'h80, 0, 0);
    wait_seq(s0);
    wait_seq(s1);
    if ((k % 2) == 0)
      expect_rsp(s0, STATUS_FAULT, CAUSE_PERM_USER, "user request merged with supervisor");
    expect_rsp(s1, STATUS_OK, CAUSE_NONE, "supervisor request merged with user");
  end
endtask

// Two cores miss on one page with different access types
static task automatic test_merge_cores();
  ctx_t n = make_nested(72, 1);
  int s0, s1, s2;
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  set_ctx(0, n);
  set_ctx(c1, n);
  for (int k = 0; k < 6; k++)
    map_va(n, region(1 + k), new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
           k != 2, 1, k == 4), build.hattr());
  $display("merge_cores: fetch, load and store of one page from two cores in one cycle");
  for (int k = 0; k < 6; k++) begin
    s0 = issue(1, region(1 + k) + 48'h100, 0, 0);
    s1 = issue(3 * c1 + 2, region(1 + k) + 48'h200, 1, 0);
    s2 = issue(3 * c1, region(1 + k) + 48'h300, 0, 0);
    wait_seq(s0);
    wait_seq(s1);
    wait_seq(s2);
    expect_rsp(s0, STATUS_OK, CAUSE_NONE, "load merged with a store from another core");
    if (k == 2)
      expect_rsp(s1, STATUS_FAULT, CAUSE_PERM_WRITE,
                 "store to a read-only page merged with a load");
    if (k == 4)
      expect_rsp(s2, STATUS_FAULT, CAUSE_PERM_EXEC, "fetch from an NX page merged with a load");
  end
endtask

// A walk in another PCID reads a global leaf while a second core remaps and INVLPGs it
static task automatic race_global(bit host);
  ctx_t a, b;
  bit [47:0] va = region(3) + 48'h0000_0045_6000;
  bit [47:0] pa_old = new_pa_chunk() + 48'h1000;
  bit [47:0] pa_new = new_pa_chunk() + 48'h2000;
  bit [47:0] ipa_old = new_ipa_chunk() + 48'h1000;
  bit [47:0] ipa_new = new_ipa_chunk() + 48'h2000;
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  int s;
  if (host) begin
    a = make_host(2);
    b = a;
    b.asid = 1;
    map_va(a, va, 0, pa_old, SIZE_4K, SIZE_4K, build.gattr(), build.hattr(1, 1, 1, 1, 1, MT_WB, 1));
  end else begin
    a = make_nested(5, 2);
    b = a;
    b.pcid = 1;
    map_va(a, va, ipa_old, pa_old, SIZE_4K, SIZE_4K, build.gattr(1, 1, 0, 1, 0, 0, 1, 1),
           build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
    map_s2(a, ipa_new, pa_new, SIZE_4K, build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  end
  set_ctx(0, a);
  set_ctx(c1, b);
  mem.log_edits = 1;
  u_mem.fixed_latency = 60;
  mem.rd_trig_key = (host ? build.host_slot(a.hroot, va, 3, 0) : guest_leaf_addr(a, va, 3)) >> 3;
  mem.rd_trig_hit = 0;
  mem.rd_trig_armed = 1;
  s = issue(1, va, 0, 0);
  while (!mem.rd_trig_hit) @(posedge clk);

  // Remap while the walk holds the old global leaf
  @(negedge clk);
  if (host)
    map_va(b, va, 0, pa_new, SIZE_4K, SIZE_4K, build.gattr(), build.hattr(1, 1, 1, 1, 1, MT_WB, 1));
  else
    build.guest_map(1, b.s2root, b.groot, va, ipa_new, SIZE_4K, build.gattr(1, 1, 0, 1, 0, 0, 1, 1
                    ));
  invalidate(c1, host ? INV_HOST_VA : INV_GUEST_VA, va, host ? b.asid : b.pcid, b.vmid);
  wait_seq(s);
  u_mem.fixed_latency = 0;
  remap_check(0, a, va, pa_new & ~48'hFFF, "walking core after the INVLPG");
  remap_check(c1, b, va, pa_new & ~48'hFFF, "remapping core after the INVLPG");
  repeat (200) @(posedge clk);
  remap_check(0, a, va, pa_new & ~48'hFFF, "walking core later");
endtask

static task automatic test_race_global();
  $display("race_global: guest variant");
  race_global(0);
  $display("race_global: host variant");
  race_global(1);
endtask

// Guest global flush after an upper-level entry is repointed
static task automatic test_global_repoint();
  ctx_t n = make_nested(73, 4);
  bit [47:0] base = region(5);
  bit [47:0] pa_new;
  bit [47:0] slot;
  bit [63:0] old_l1;
  set_ctx(0, n);
  for (int k = 0; k < 8; k++)
    map_va(n, base + 48'h0020_0000 * k + 48'h3000, new_ipa_chunk(), new_pa_chunk(), SIZE_4K,
           SIZE_4K, build.gattr(), build.hattr());
  $display("global_repoint: warm walk caches under one level-1 entry");
  for (int k = 0; k < 8; k++) expect_ok(1, base + 48'h0020_0000 * k + 48'h3000, 0, 0, "warm");

  // Repoint the level-1 entry at a new level-2 table with new leaves
  mem.log_edits = 1;
  slot = guest_leaf_addr(n, base, 1);
  old_l1 = mem.peek(slot);
  build.set_word(slot, 64'd0, FMT_GUEST);
  pa_new = new_pa_chunk();
  for (int k = 0; k < 8; k++)
    map_va(n, base + 48'h0020_0000 * k + 48'h3000, new_ipa_chunk(), pa_new + 48'h0010_0000 * k,
           SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
  if (mem.peek(slot) == old_l1) fail("level-1 entry was not repointed");
  invalidate(0, INV_GUEST_GLOBAL, 0, 0, n.vmid);
  $display("global_repoint: walks after the global flush must use the new table");
  for (int k = 0; k < 8; k++)
    remap_check(0, n, base + 48'h0020_0000 * k + 48'h3000, pa_new + 48'h0010_0000 * k,
                "after repoint and flush");
endtask

// Context writes while lookups run, old context until the commit
static task automatic test_ctx_switch();
  ctx_t a = make_nested(74, 5);
  ctx_t b = make_nested(74, 6, a.s2root);
  bit [47:0] va[8];
  for (int k = 0; k < 8; k++) begin
    va[k] = region(1 + k) + 48'h7000;
    map_va(a, va[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
           build.hattr());
    map_va(b, va[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
           build.hattr());
  end
  set_ctx(0, a);
  $display("ctx_switch: shadow writes and commits under full-rate lookups");
  for (int round = 0; round < 6; round++) begin
    ctx_t t = (round % 2 == 0) ? b : a;
    for (int k = 0; k < 300; k++)
    void'(issue(($urandom % 3), va[$urandom%8] + 48'(($urandom % 512) * 8), $urandom % 2, 0));
    repeat (20) @(posedge clk);
    reg_write(core_reg(0, CORE_PCID), {20'd0, t.pcid});
    repeat (5) @(posedge clk);
    reg_write(core_reg(0, CORE_GROOT_LO), {t.groot[19:0], 12'd0});
    reg_write(core_reg(0, CORE_GROOT_HI), {16'd0, t.groot[35:20]});
    repeat (5) @(posedge clk);
    reg_write(core_reg(0, CORE_COMMIT), 1);
    wait_idle();
  end
endtask

// Two processes share PCID 0 under one VMID with different roots
static task automatic test_shared_pcid0();
  ctx_t a = make_nested(75, 0);
  ctx_t b = make_nested(75, 0, a.s2root);
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  bit [47:0] va[6];
  for (int k = 0; k < 6; k++) begin
    va[k] = region(1 + k) + 48'h2000;
    map_va(a, va[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
           build.hattr());
    map_va(b, va[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
           build.hattr());
  end
  set_ctx(0, a);
  set_ctx(c1, b);
  $display("shared_pcid0: two roots, one PCID, %0s", c1 == 0 ? "one core" : "two cores");
  for (int k = 0; k < 600; k++) begin
    int core = (c1 == 0) ? 0 : $urandom % 2;
    void'(issue(
        3 * core + ($urandom % 3), va[$urandom%6] + 48'(($urandom % 512) * 8), $urandom % 2, 0
    ));
  end
  wait_idle();
  $display("shared_pcid0: one core switches roots by commit");
  for (int round = 0; round < 4; round++) begin
    ctx_t t = (round % 2 == 0) ? b : a;
    set_ctx(0, t);
    for (int k = 0; k < 100; k++) void'(issue(1 + ($urandom % 2), va[$urandom%6], 0, 0));
    wait_idle();
  end
endtask

// Move a guest table page held in the walk cache and invalidate it by IPA
static task automatic test_s2_ipa_table();
  for (int lv = 0; lv < 4; lv++) begin
    ctx_t n = make_nested(16'(80 + lv), 1);
    bit [47:0] x = region(2) + 48'h0000_0004_0000;
    bit [47:0] y;
    bit [47:0] tipa, old_pa, new_pa;
    bit [47:0] ipa_x;
    int s;
    // Y shares the table page of level lv with X and has its own entry in it
    case (lv)
      0: y = x + 48'h0080_0000_0000;
      1: y = x + 48'h0000_4000_0000;
      2: y = x + 48'h0000_0020_0000;
      default: y = x + 48'h0000_0000_1000;
    endcase
    ipa_x = new_ipa_chunk() + 48'h5000;
    map_va(n, x, ipa_x, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
    map_va(n, y, new_ipa_chunk() + 48'h6000, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
           build.hattr());
    set_ctx(0, n);
    $display("s2_ipa_table: guest level %0d table page", lv);
    expect_ok(1, x, 0, 0, "warm X");
    expect_ok(1, y, 0, 0, "warm Y");
    expect_ok(1, x + 8, 0, 0, "X again");

    // Copy the table page without Y's entry, remap it, and invalidate by IPA
    mem.log_edits = 1;
    tipa = build.guest_slot_ipa(1, n.s2root, n.groot, y, lv) & ~48'hFFF;
    old_pa = build.s2_translate(n.s2root, tipa) & ~48'hFFF;
    new_pa = {build.alloc_pa_page(), 12'h000};
    for (int w = 0; w < 512; w++) begin
      bit [63:0] v = mem.peek(old_pa + 48'(w * 8));
      if (v != 0) build.set_word(new_pa + 48'(w * 8), v, FMT_GUEST);
    end
    build.set_word(new_pa + {build.index(y, lv), 3'b000}, 64'd0, FMT_GUEST);
    map_s2(n, tipa, new_pa, SIZE_4K, build.hattr());
    invalidate(0, INV_S2_IPA, tipa, 0, n.vmid);
    s = issue(1, y, 0, 0);
    wait_seq(s);
    expect_rsp(s, STATUS_FAULT, CAUSE_NOT_PRESENT, $sformatf(
               "Y after its level-%0d table page moved", lv));
    expect_ok(1, x + 16, 0, 0, "X after the move");
  end
endtask

// Stage-2 by-IPA of a 2 MiB stage-2 block that maps a guest page table
static task automatic test_s2_ipa_block();
  ctx_t n = make_nested(90, 1);
  bit [47:0] x = region(2) + 48'h0001_0000;
  bit [47:0] y = x + 48'h1000;
  bit [47:0] blk_ipa = new_ipa_chunk() + 48'h0020_0000;
  bit [47:0] blk_pa = new_pa_chunk() + 48'h0040_0000;
  bit [47:0] blk_pa2 = new_pa_chunk() + 48'h0060_0000;
  bit [47:0] l3_ipa = blk_ipa + 48'h0003_0000;
  bit [47:0] old_l3;
  bit [47:0] l2slot;
  int s;
  map_va(n, x, new_ipa_chunk() + 48'h1000, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
         build.hattr());
  map_va(n, y, new_ipa_chunk() + 48'h2000, new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
         build.hattr());

  // Place the level-3 table inside a 2 MiB stage-2 block
  map_s2(n, blk_ipa, blk_pa, SIZE_2M, build.hattr());
  old_l3 = guest_leaf_addr(n, x, 3) & ~48'hFFF;
  for (int w = 0; w < 512; w++) begin
    bit [63:0] v = mem.peek(old_l3 + 48'(w * 8));
    if (v != 0) build.set_word(blk_pa + (l3_ipa & 48'h1F_FFFF) + 48'(w * 8), v, FMT_GUEST);
  end
  l2slot = guest_leaf_addr(n, x, 2);
  build.set_word(l2slot, (mem.peek(l2slot
                 ) & ~64'h0000_FFFF_FFFF_F000) | {16'd0, l3_ipa[47:12], 12'h000}, FMT_GUEST);
  set_ctx(0, n);
  $display("s2_ipa_block: warm the walk caches through the block");
  expect_ok(1, x, 0, 0, "warm X");
  expect_ok(1, y, 0, 0, "warm Y");

  // Move the block, drop Y from its copy, invalidate one page of the block
  mem.log_edits = 1;
  for (int w = 0; w < 512; w++) begin
    bit [63:0] v = mem.peek(blk_pa + (l3_ipa & 48'h1F_FFFF) + 48'(w * 8));
    if (v != 0) build.set_word(blk_pa2 + (l3_ipa & 48'h1F_FFFF) + 48'(w * 8), v, FMT_GUEST);
  end
  build.set_word(blk_pa2 + (l3_ipa & 48'h1F_FFFF) + {build.index(y, 3), 3'b000}, 64'd0, FMT_GUEST);
  map_s2(n, blk_ipa, blk_pa2, SIZE_2M, build.hattr());
  invalidate(0, INV_S2_IPA, blk_ipa + 48'h0010_0000, 0, n.vmid);
  s = issue(1, y, 0, 0);
  wait_seq(s);
  expect_rsp(s, STATUS_FAULT, CAUSE_NOT_PRESENT, "Y after its table's 2 MiB block moved");
  expect_ok(1, x + 8, 0, 0, "X after the block moved");
endtask

// Shootdown between a walk's guest level 2 and its stage-2 leaf
static task automatic test_sdn_mid_walk();
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  for (int variant = 0; variant < 2; variant++) begin
    ctx_t n = make_nested(16'(91 + variant), 1);
    bit [47:0] va = region(4) + 48'h0000_0023_4000;
    bit [47:0] ipa = new_ipa_chunk() + 48'h3000;
    bit [47:0] ipa2 = new_ipa_chunk() + 48'h4000;
    bit [47:0] pa2 = new_pa_chunk() + 48'h5000;
    int s;
    map_va(n, va, ipa, new_pa_chunk() + 48'h1000, SIZE_4K, SIZE_4K, build.gattr(), build.hattr());
    map_s2(n, ipa2, pa2, SIZE_4K, build.hattr());
    set_ctx(0, n);
    set_ctx(c1, n);
    mem.log_edits = 1;
    u_mem.fixed_latency = 60;
    mem.rd_trig_key = guest_leaf_addr(n, va, 2) >> 3;
    mem.rd_trig_hit = 0;
    mem.rd_trig_armed = 1;
    $display("sdn_mid_walk: %s lands after the guest level-2 read",
             variant == 0 ? "guest INVLPG" : "stage-2 by-IPA");
    s = issue(1, va, 0, 0);
    while (!mem.rd_trig_hit) @(posedge clk);
    @(negedge clk);
    if (variant == 0) begin
      build.guest_map(1, n.s2root, n.groot, va, ipa2, SIZE_4K, build.gattr());
      invalidate(c1, INV_GUEST_VA, va, n.pcid, n.vmid);
    end else begin
      map_s2(n, ipa, pa2, SIZE_4K, build.hattr());
      invalidate(c1, INV_S2_IPA, ipa, 0, n.vmid);
    end
    wait_seq(s);
    u_mem.fixed_latency = 0;
    remap_check(0, n, va, pa2 & ~48'hFFF, "after the mid-walk shootdown");
    remap_check(c1, n, va, pa2 & ~48'hFFF, "other core after the mid-walk shootdown");
  end
endtask

// Reset in mid-traffic, quiet ports in reset, access in the first cycle after
static task automatic test_reset();
  ctx_t n = make_nested(100, 1);
  ctx_t h0;
  bit [47:0] va[8];
  longint release_cycle;
  int s[$];
  int si;
  build.table_a = 0;
  for (int k = 0; k < 8; k++) begin
    va[k] = region(1 + k) + 48'h3000;
    map_va(n, va[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
           build.hattr());
  end

  // Host tables at root page 0, the reset context
  h0 = '{default: 0};
  build.host_map(0, 48'h0000_0000_1000, new_pa_chunk(), SIZE_4K, build.hattr());
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  for (int round = 0; round < 3; round++) begin
    $display("reset: round %0d, traffic then reset in mid-flight", round);
    u_mem.min_latency = 10;
    u_mem.max_latency = 80;
    for (int k = 0; k < 40 * NUM_CORES; k++)
    void'(issue(
        $urandom % NUM_PORTS, va[$urandom%8] + 48'(($urandom % 4) * 48'h1000), $urandom % 2, 0
    ));
    for (int c = 0; c < NUM_CORES; c++)
    void'(invalidate_nb(c, INV_GUEST_VA, va[c%8], n.pcid, n.vmid));
    repeat (50 + $urandom % 200) @(posedge clk);
    @(negedge clk);
    rst_n = 0;
    repeat (4) @(negedge clk);
    if (outstanding != 0 || inv_outstanding != 0) fail("scoreboard kept requests across reset");
    rst_n = 1;
    release_cycle = cycle;

    // Requests waiting at the first edge after release
    s.delete();
    for (int c = 0; c < NUM_CORES; c++) begin
      s.push_back(issue(3 * c, 48'h0000_0000_1010, 0, 0));
      s.push_back(issue(3 * c + 1, 48'h0000_0000_1020, 0, 0));
      s.push_back(issue(3 * c + 2, 48'h0000_0000_1030, 1, 0));
      void'(invalidate_nb(c, INV_HOST_ASID, 0, 5, 0));
    end
    foreach (s[k]) wait_seq(s[k]);
    foreach (s[k]) begin
      expect_rsp(s[k], STATUS_OK, CAUSE_NONE, "access in the first cycle after reset");
      if (seq_accept.exists(s[k]) && seq_accept[s[k]] != release_cycle + 2)
        fail($sformatf(
             "lookup %0d accepted in cycle %0d after reset, expected the first cycle",
             k,
             seq_accept[s[k]] - release_cycle - 1
             ));
    end
    wait_idle();
    if (first_inv_accept != release_cycle + 2)
      fail($sformatf(
           "invalidation port not ready in the first cycle after reset (accepted %0d cycles late)",
           first_inv_accept - release_cycle - 2
           ));
    for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  end
  $display("reset: traffic after reset");
  for (int k = 0; k < 20 * NUM_CORES; k++)
    void'(issue(
        $urandom % NUM_PORTS, va[$urandom%8] + 48'(($urandom % 4) * 48'h1000), $urandom % 2, 0
    ));
  wait_idle();
endtask

// Register map, access errors, interrupt and counters
static task automatic apb_expect(bit write, bit [11:0] addr, bit [31:0] data, bit expect_err,
                          input bit [3:0] strb = 4'hF, input bit [2:0] prot = 3'b001);
  bit [31:0] rd;
  bit err;
  apb(write, addr, data, rd, err, strb, prot);
  if (err != expect_err)
    fail($sformatf(
         "APB %s %h data %h: PSLVERR %0d, expected %0d",
         write ? "write" : "read",
         addr,
         data,
         err,
         expect_err
         ));
endtask

static task automatic test_regs();
  bit [31:0] v;
  int bad = 0;
  $display("regs: reset values");
  reg_read(REG_ID, v);
  if (v != PST_ID_VALUE) fail($sformatf("ID %h", v));
  reg_read(REG_CONFIG, v);
  reg_read(REG_CTRL, v);
  reg_read(REG_WALK_TIMEOUT, v);
  reg_read(REG_RETRY_LIMIT, v);
  reg_read(REG_SCRUB_INTERVAL, v);
  reg_read(REG_IRQ_ENABLE, v);
  reg_read(REG_IRQ_STATUS, v);
  if (v != 0) fail($sformatf("IRQ_STATUS %h after reset", v));
  reg_read(REG_ERRLOG_INFO, v);
  if (v != 0) fail($sformatf("ERRLOG_INFO %h after reset", v));
  for (int k = 0; k < 8; k++) begin
    reg_read(12'(ras_count_addr(k)), v);
    if (v != 0) fail($sformatf("COUNT%0d %h after reset", k, v));
  end
  for (int c = 0; c < NUM_CORES; c++)
    for (int off = 0; off <= 'h24; off += 4) reg_read(core_reg(c, 6'(off)), v);

  $display("regs: read back every writable field");
  reg_write(REG_CTRL, 0);
  reg_write(REG_WALK_TIMEOUT, 20'hABCDE);
  reg_write(REG_RETRY_LIMIT, 8'h5A);
  reg_write(REG_SCRUB_INTERVAL, 16'h1234);
  reg_write(REG_IRQ_ENABLE, 8'h00);
  for (int c = 0; c < NUM_CORES; c++) begin
    reg_write(core_reg(c, CORE_VMID), $urandom & 32'hFFFF);
    reg_write(core_reg(c, CORE_PCID), $urandom & 32'hFFF);
    reg_write(core_reg(c, CORE_ASID), $urandom & 32'hFFF);
    reg_write(core_reg(c, CORE_GROOT_LO), $urandom & 32'hFFFF_F000);
    reg_write(core_reg(c, CORE_GROOT_HI), $urandom & 32'hFFFF);
    reg_write(core_reg(c, CORE_HROOT_LO), $urandom & 32'hFFFF_F000);
    reg_write(core_reg(c, CORE_HROOT_HI), $urandom & 32'hFFFF);
    reg_write(core_reg(c, CORE_S2ROOT_LO), $urandom & 32'hFFFF_F000);
    reg_write(core_reg(c, CORE_S2ROOT_HI), $urandom & 32'hFFFF);
    reg_write(core_reg(c, CORE_MODE), $urandom % 3);
    for (int off = 0; off <= 'h28; off += 4) reg_read(core_reg(c, 6'(off)), v);
  end
  reg_read(REG_CTRL, v);
  reg_read(REG_WALK_TIMEOUT, v);
  reg_read(REG_RETRY_LIMIT, v);
  reg_read(REG_SCRUB_INTERVAL, v);

  $display("regs: access errors");
  clear_ras();
  reg_write(REG_IRQ_ENABLE, 32'h40);
  apb_expect(1, REG_ID, 0, 1);
  bad++;
  repeat (20) @(posedge clk);
  if (!err_irq) fail("err_irq low 20 cycles after an enabled APB error");
  apb_expect(1, REG_CONFIG, 0, 1);
  apb_expect(1, REG_ERRLOG_INFO, 0, 1);
  apb_expect(1, REG_ERRLOG_ADDR_LO, 0, 1);
  apb_expect(1, REG_ERRLOG_ADDR_HI, 0, 1);
  apb_expect(1, REG_CTRL, 2, 1);
  apb_expect(1, REG_WALK_TIMEOUT, 32'h0010_0000, 1);
  apb_expect(1, REG_RETRY_LIMIT, 32'h100, 1);
  apb_expect(1, REG_SCRUB_INTERVAL, 0, 1);
  apb_expect(1, REG_SCRUB_INTERVAL, 32'h1_0000, 1);
  apb_expect(1, REG_IRQ_ENABLE, 32'h100, 1);
  apb_expect(1, core_reg(0, CORE_MODE), 3, 1);
  apb_expect(1, core_reg(0, CORE_MODE), 4, 1);
  apb_expect(1, core_reg(0, CORE_VMID), 32'h1_0000, 1);
  apb_expect(1, core_reg(0, CORE_PCID), 32'h1000, 1);
  apb_expect(1, core_reg(0, CORE_ASID), 32'h1000, 1);
  apb_expect(1, core_reg(0, CORE_GROOT_LO), 32'h0000_1001, 1);
  apb_expect(1, core_reg(0, CORE_HROOT_LO), 32'h0000_0800, 1);
  apb_expect(1, core_reg(0, CORE_S2ROOT_LO), 32'h0000_0001, 1);
  apb_expect(1, core_reg(0, CORE_GROOT_HI), 32'h1_0000, 1);
  apb_expect(1, REG_CTRL, 1, 1, 4'h7);
  apb_expect(1, REG_CTRL, 1, 1, 4'h0);
  apb_expect(1, REG_CTRL, 1, 1, 4'hF, 3'b000);
  apb_expect(0, REG_ID, 0, 1, 4'hF, 3'b110);
  apb_expect(0, 12'h018, 0, 1);
  apb_expect(0, 12'h028, 0, 1);
  apb_expect(1, 12'h064, 0, 1);
  apb_expect(0, 12'h0FC, 0, 1);
  apb_expect(0, 12'h002, 0, 1);
  apb_expect(0, core_reg(0, 6'h2C), 0, 1);
  apb_expect(1, core_reg(0, 6'h3C), 0, 1);
  apb_expect(0, 12'h100 + 12'(NUM_CORES) * 12'h40, 0, 1);
  apb_expect(1, 12'hFFC, 0, 1);
  bad += 32;
  reg_read(12'(ras_count_addr(RAS_APB)), v);
  if (v != bad) fail($sformatf("COUNT6 is %0d after %0d APB errors", v, bad));
  reg_read(REG_ERRLOG_INFO, v);
  if (!v[0] || !v[1] || v[6:4] != RAS_APB || v[10:8] != RAS_SRC_CSR)
    fail($sformatf("ERRLOG_INFO %h after APB errors", v));
  reg_read(REG_ERRLOG_ADDR_LO, v);
  if (v != REG_ID) fail($sformatf("ERRLOG_ADDR_LO %h, expected the first failing PADDR", v));

  $display("regs: interrupt status, enable and counters");
  reg_read(REG_IRQ_STATUS, v);
  if (v != 32'h40) fail($sformatf("IRQ_STATUS %h, expected class 6 only", v));
  repeat (20) @(posedge clk);
  reg_write(REG_IRQ_STATUS, 32'h40);
  repeat (3) @(posedge clk);
  if (err_irq) fail("err_irq still high 3 cycles after IRQ_STATUS cleared");
  reg_read(REG_IRQ_STATUS, v);
  if (v != 0) fail($sformatf("IRQ_STATUS %h after W1C", v));
  apb_expect(1, REG_ID, 0, 1);
  reg_write(REG_IRQ_ENABLE, 0);
  repeat (3) @(posedge clk);
  if (err_irq) fail("err_irq high with the class disabled");
  reg_write(12'(ras_count_addr(RAS_APB)), 32'h1234);
  reg_read(12'(ras_count_addr(RAS_APB)), v);
  if (v != 0) fail($sformatf("COUNT6 %h after a write", v));
  reg_write(REG_ERRLOG_CLEAR, 1);
  reg_read(REG_ERRLOG_INFO, v);
  if (v[0]) fail("error log valid after ERRLOG_CLEAR");
  reg_read(core_reg(0, CORE_COMMIT), v);
  reg_read(REG_ERRLOG_CLEAR, v);
endtask

// Flip one bit in every entry of every array of one kind
static task automatic flip_all(int kind);
  int n = 0;
  @(negedge clk);
  foreach (flip_kind[i])
    if (flip_kind[i] == kind) begin
      flip_req[i] = 1;
      n++;
    end
  @(negedge clk);
  @(negedge clk);
  if (n == 0) fail($sformatf("no fault injector of kind %0d is bound", kind));
endtask

static task automatic test_ras_flip();
  ctx_t n = make_nested(110, 1);
  bit [47:0] va[16];
  bit [31:0] v;
  int counts[3];
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  for (int k = 0; k < 16; k++) begin
    va[k] = region(1 + k) + 48'h5000;
    map_va(n, va[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(),
           build.hattr());
  end
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  clear_ras();
  begin
    int bound[3] = '{0, 0, 0};
    foreach (flip_kind[i]) bound[flip_kind[i]]++;
    $display("ras_flip: %0d L1, %0d L2 and %0d walk-cache injectors bound", bound[0], bound[1],
             bound[2]);
  end
  for (int round = 0; round < 12; round++) begin
    for (int c = 0; c < NUM_CORES; c++)
    for (int k = 0; k < 16; k++) void'(issue(3 * c + 1 + (k % 2), va[k], 0, 0));
    wait_idle();
    flip_all(FLIP_L1);
    if (round % 2 == 0) flip_all(FLIP_L2);
    if (round % 3 == 0) flip_all(FLIP_PWC);

    // A shootdown clearing the corrupted entries while lookups read them
    if (round % 4 == 1) begin
      for (int k = 0; k < 16; k++) void'(issue(3 * c1 + 1, va[k], 0, 0));
      void'(invalidate_nb(0, INV_GUEST_VA, va[round%16], n.pcid, n.vmid));
      void'(invalidate_nb(c1, INV_S2_VMID, 0, 0, n.vmid));
    end
  end
  for (int c = 0; c < NUM_CORES; c++)
    for (int k = 0; k < 16; k++) void'(issue(3 * c + 1, va[k], 0, 0));
  wait_idle();
  for (int k = 0; k < 3; k++) begin
    reg_read(12'(ras_count_addr(k)), v);
    counts[k] = v;
  end
  $display("ras_flip: %0d bits flipped, parity events L1 %0d, L2 %0d, walk caches %0d", flip_count,
           counts[0], counts[1], counts[2]);
  if (flip_count == 0) fail("no bit was flipped");
  if (counts[0] == 0) fail("no L1 parity event counted after flipping every L1 entry");
  if (counts[1] == 0) fail("no L2 parity event counted after flipping every L2 entry");
  if (counts[2] == 0)
    fail("no walk-cache parity event counted after flipping every walk-cache entry");
endtask

// Random traffic with table edits, invalidations and context switches
typedef struct {
  ctx_t      ctx;
  bit [47:0] va;
  bit [47:0] ipa;
  bit [1:0]  gsize;
  bit [1:0]  s2size;
  bit        is_global;
  bit        editable;
  bit [47:0] frag[4];
  int        frags;
} rmap_t;

static rmap_t rmaps[$];
static ctx_t rctx[$];
static bit random_running;

static function automatic void random_map(ctx_t c, bit [47:0] va, bit [1:0] gsize, bit [1:0] s2size,
                                   bit glob, bit editable);
  rmap_t m;
  gattr_t g = build.gattr(
      $urandom % 16 != 0,
      $urandom % 8 != 0,
      $urandom % 16 == 0,
      glob,
      $urandom % 8 == 0,
      $urandom % 8 == 0,
      $urandom % 2,
      $urandom % 2
  );
  hattr_t h = build.hattr(
      $urandom % 32 != 0,
      $urandom % 16 != 0,
      $urandom % 16 != 0,
      $urandom % 8 != 0,
      glob,
      3'($urandom % 5),
      $urandom % 2
  );
  m.ctx = c;
  m.va = va;
  m.gsize = gsize;
  m.s2size = (s2size > gsize) ? gsize : s2size;
  m.is_global = glob;
  m.editable = editable;
  m.ipa = new_ipa_chunk() | (va & size_mask(gsize) & ~size_mask(m.s2size));
  map_va(c, va, m.ipa, new_pa_chunk() | (va & 48'h3FFF_F000), gsize, m.s2size, g, h);
  m.frag[0] = va & ~size_mask(m.s2size);
  m.frags = 1;

  // Back a large guest page with a few more stage-2 pages
  if (c.mode == MODE_NESTED && m.gsize > m.s2size)
    for (int k = 1; k < 4; k++) begin
      bit [47:0] fva = (va & ~size_mask(gsize)) |
          ({$urandom, $urandom} & size_mask(gsize) & ~size_mask(m.s2size));
      map_s2(c, (m.ipa & ~size_mask(gsize)) | (fva & size_mask(gsize)),
             new_pa_chunk() | (fva & 48'h3FFF_F000), m.s2size, h);
      m.frag[m.frags++] = fva;
    end
  rmaps.push_back(m);
endfunction

// Edit one mapping and issue the invalidation software must issue
static task automatic random_edit();
  int editable[$];
  rmap_t m;
  int core = $urandom % NUM_CORES;
  int choice = $urandom % 8;
  bit [47:0] pa = new_pa_chunk();
  gattr_t g;
  hattr_t h;
  bit [47:0] slot;
  foreach (rmaps[k]) if (rmaps[k].editable) editable.push_back(k);
  m = rmaps[editable[$urandom%editable.size()]];
  g = build.gattr($urandom % 4 != 0, 1, $urandom % 8 == 0, m.is_global, 0, 0, $urandom % 2,
                  $urandom % 2);
  h = build.hattr(1, $urandom % 4 != 0, 1, 1, m.is_global, MT_WB, $urandom % 2);
  @(negedge clk);
  if (m.ctx.mode == MODE_NESTED && choice == 0) begin
    map_s2(m.ctx, m.ipa, pa, m.s2size, h);
    if ($urandom % 4 != 0) void'(invalidate_nb(core, INV_S2_IPA, m.ipa, 0, m.ctx.vmid));
    else void'(invalidate_nb(core, INV_S2_VMID, 0, 0, m.ctx.vmid));
    return;
  end
  if (choice == 1) begin
    slot = (m.ctx.mode == MODE_HOST) ?
        build.host_slot(m.ctx.hroot, m.va, build.size_level(m.gsize), 0) :
        guest_leaf_addr(m.ctx, m.va, build.size_level(m.gsize));
    build.set_word(slot, 64'd0, m.ctx.mode == MODE_HOST ? FMT_HOST : FMT_GUEST);
  end else if (m.ctx.mode == MODE_HOST) build.host_map(m.ctx.hroot, m.va, pa, m.gsize, h);
  else if (m.ctx.mode == MODE_S2OFF) build.guest_map(0, 0, m.ctx.groot, m.va, pa, m.gsize, g);
  else begin
    bit [47:0] ipa2 = new_ipa_chunk() | (m.va & size_mask(m.gsize) & ~size_mask(m.s2size));
    for (int f = 0; f < m.frags; f++)
    map_s2(m.ctx, (ipa2 & ~size_mask(m.gsize)) | (m.frag[f] & size_mask(m.gsize)), pa, m.s2size,
           build.hattr());
    for (int k = 0; k < rmaps.size(); k++)
    if (rmaps[k].va == m.va && rmaps[k].ctx.groot == m.ctx.groot) rmaps[k].ipa = ipa2;
    build.guest_map(1, m.ctx.s2root, m.ctx.groot, m.va, ipa2, m.gsize, g);
  end
  if (m.ctx.mode == MODE_HOST) begin
    if ($urandom % 3 != 0)
      void'(invalidate_nb(core, INV_HOST_VA, m.va | 48'(($urandom % 4) * 48'h1000), m.ctx.asid, 0));
    else if (m.is_global) void'(invalidate_nb(core, INV_HOST_VA, m.va, m.ctx.asid, 0));
    else void'(invalidate_nb(core, INV_HOST_ASID, 0, m.ctx.asid, 0));
  end else begin
    int kind;
    bit [47:0] addr = (m.va & ~size_mask(m.gsize)) | ($urandom & size_mask(m.gsize) & 48'h3FFF_F000);
    case ($urandom % 8)
      0: kind = INV_GUEST_GLOBAL;
      1: kind = m.is_global ? INV_GUEST_GLOBAL : INV_GUEST_PCID;
      2: kind = m.is_global ? INV_GUEST_GLOBAL : INV_GUEST_ALL;
      default: kind = INV_GUEST_VA;
    endcase
    void'(invalidate_nb(core, 4'(kind), addr, m.ctx.pcid, m.ctx.vmid));

    // Tables shared by two PCIDs need the second one flushed as well
    foreach (rctx[k])
    if (rctx[k].groot == m.ctx.groot && rctx[k].pcid != m.ctx.pcid &&
          (kind == INV_GUEST_VA || kind == INV_GUEST_PCID))
      void'(invalidate_nb((core + 1) % NUM_CORES, 4'(kind), addr, rctx[k].pcid, m.ctx.vmid));
  end
endtask

// Mappings whose table words make their walks end in an error
typedef struct {
  ctx_t      ctx;
  bit [47:0] va;
  bit [3:0]  cause;
  bit        counted;
} emap_t;

// Lookups of those pages, with the address space they were accepted in
typedef struct {
  int seq;
  int port;
  int page;
  bit resolved;
  bit own;
} elook_t;

static emap_t emaps[$];
static elook_t elooks[$];
static bit random_active;
static bit ctx_busy;

// Map one page in its own 1 GiB region and mark the word that breaks it
static task automatic error_map(ctx_t c, int k, bit [3:0] cause, int variant, bit counted = 1);
  emap_t e;
  bit [47:0] va = region(200 + k) + 48'h5000;
  bit [47:0] ipa = new_ipa_chunk() + 48'h5000;
  bit clear_ad = (cause != CAUSE_BUS_ERROR) || variant == 2;
  bit [47:0] word;
  map_va(c, va, ipa, new_pa_chunk() + 48'h5000, SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, !clear_ad, !clear_ad), build.hattr(1, 1, 1, 1, 0, MT_WB, !clear_ad));
  if (c.mode == MODE_HOST) word = build.host_slot(c.hroot, va, 3, 0);
  else if (variant == 1) word = s2_leaf_of(c, ipa);
  else word = guest_leaf_addr(c, va, 3);
  case (cause)
    CAUSE_BUS_ERROR:
    if (variant == 2) mem.xpoison[word[47:3]] = AXI_SLVERR;
    else mem.poison[word[47:3]] = variant == 1 ? AXI_DECERR : AXI_SLVERR;
    CAUSE_NO_EXCL: mem.xrefuse[word[47:3]] = 1;
    CAUSE_RETRY: mem.xbreak[word[47:3]] = 100;
    default: mem.stall[word[47:3]] = 5000;
  endcase
  e.ctx = c;
  e.va = va;
  e.cause = cause;
  e.counted = counted;
  emaps.push_back(e);
endtask

static function automatic bit same_space(ctx_t a, ctx_t b);
  if (a.mode != b.mode) return 0;
  if (a.mode == MODE_HOST) return a.hroot == b.hroot;
  return a.groot == b.groot && a.vmid == b.vmid;
endfunction

// Program the random test's registers and a context on every core
static task automatic random_setup();
  reg_write(REG_WALK_TIMEOUT, 3000);
  reg_write(REG_RETRY_LIMIT, 2);
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, rctx[c%rctx.size()]);
endtask

// Switch one core's context, one switch at a time
static task automatic random_switch(int core, ctx_t c);
  while (ctx_busy) @(posedge clk);
  ctx_busy = 1;
  set_ctx(core, c);
  ctx_busy = 0;
endtask

// Look up one error page, taking the causes in turn
static task automatic random_error_lookup(int step);
  bit [3:0] cause;
  int pages[$];
  int ports[$];
  int page;
  int port;
  elook_t e;
  case (step % 4)
    0: cause = CAUSE_BUS_ERROR;
    1: cause = CAUSE_NO_EXCL;
    2: cause = CAUSE_RETRY;
    default: cause = CAUSE_TIMEOUT;
  endcase
  // Mostly the counted pages, because a stalled walk holds a walker for the whole limit
  foreach (emaps[k])
  if (emaps[k].cause == cause && (emaps[k].counted || $urandom % 4 == 0)) pages.push_back(k);
  page = pages[$urandom%pages.size()];
  for (int p = 0; p < NUM_PORTS; p++)
  if (same_space(active[p/3], emaps[page].ctx)) ports.push_back(p);

  // Switch a core to the page's context when no core runs it
  if (ports.size() == 0) begin
    int core = $urandom % NUM_CORES;
    random_switch(core, emaps[page].ctx);
    for (int p = 3 * core; p < 3 * core + 3; p++) ports.push_back(p);
  end
  port = ports[$urandom%ports.size()];
  e.seq = issue(port, emaps[page].va + 48'(($urandom % 512) * 8), $urandom % 3 == 0, 0);

  // Send it ahead of the port's queue, so it is accepted before the next switch
  begin
    lk_item_t it = lk_q[port].pop_back();
    lk_q[port].push_front(it);
  end
  e.port = port;
  e.page = page;
  e.resolved = 0;
  e.own = 0;
  elooks.push_back(e);
endtask

// Note the address space each error-page lookup was accepted in
static function automatic void random_resolve();
  foreach (elooks[k]) begin
    if (elooks[k].resolved) continue;
    if (seq_accept.exists(elooks[k].seq)) begin
      for (int i = 0; i < 16; i++)
      if (pending[elooks[k].port][i].seq == elooks[k].seq)
        elooks[k].own = same_space(pending[elooks[k].port][i].ctx, emaps[elooks[k].page].ctx);
      elooks[k].resolved = 1;
    end else if (seq_done.exists(elooks[k].seq)) elooks[k].resolved = 1;
  end
endfunction

// Every error page looked up in its own address space must end in an error
static function automatic void random_error_check();
  bit [3:0] causes[4];
  causes[0] = CAUSE_BUS_ERROR;
  causes[1] = CAUSE_NO_EXCL;
  causes[2] = CAUSE_RETRY;
  causes[3] = CAUSE_TIMEOUT;
  random_resolve();
  foreach (causes[c]) begin
    int own = 0;
    int hit = 0;
    int other = 0;
    foreach (elooks[k]) begin
      emap_t e = emaps[elooks[k].page];
      rsp_t  r;
      if (e.cause != causes[c] || !e.counted || !elooks[k].own || !seq_rsp.exists(elooks[k].seq))
        continue;
      own++;
      r = seq_rsp[elooks[k].seq];
      if (r.status == STATUS_ERROR && r.cause == causes[c]) hit++;
      else if (r.status == STATUS_ERROR) other++;
      else
        fail($sformatf("random: lookup %0d of a %s page at va %h got %s", elooks[k].seq,
                       cause_name(causes[c]), e.va, rsp_str(r)));
    end
    $display("random: %s pages looked up %0d times in their own address space, %0d answered %s, %0d another error",
             cause_name(causes[c]), own, hit, cause_name(causes[c]), other);
    if (own < 3)
      fail($sformatf("random: only %0d lookups of %s pages in their own address space, 3 needed",
                     own, cause_name(causes[c])));
    else if (hit == 0)
      fail($sformatf("random: %0d lookups of %s pages, but no error %s", own,
                     cause_name(causes[c]), cause_name(causes[c])));
  end
endfunction

static task automatic test_random();
  int cycles;
  int resets;
  int depth;
  int edit_gap;
  int edits = 0;
  int fault_causes[16];
  int switches = 0;
  int reserved = 0;
  int cross_lookups = 0;
  int frag_lookups = 0;
  int resets_done = 0;
  int flush_rate;
  longint start_flushes = flushes;
  longint start_cancels = cancels;
  longint start_cycle;
  longint start_responses;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
  if (!$value$plusargs("resets=%d", resets)) resets = 0;
  if (!$value$plusargs("depth=%d", depth)) depth = 6;
  if (!$value$plusargs("edit_gap=%d", edit_gap)) edit_gap = 500;
  if (!$value$plusargs("flush_rate=%d", flush_rate)) flush_rate = 0;
  rmaps.delete();
  rctx.delete();
  emaps.delete();
  elooks.delete();
  ctx_busy = 0;
  rctx.push_back(make_nested(200, 1));
  rctx.push_back(make_nested(200, 2, rctx[0].s2root));
  rctx.push_back(make_nested(201, 1));
  rctx.push_back(make_s2off(202, 3));
  rctx.push_back(make_host(9));
  rctx.push_back(make_host(10));
  rctx.push_back(make_nested(200, 3, rctx[0].s2root));
  rctx.push_back(make_host(11));

  // PCIDs 1 and 2 of VMID 200 share guest tables, PCID 3 has its own. Every
  // context maps its own VA regions, and lookups also reach into the regions
  // of other contexts, where only global entries may answer. The mappings of
  // ASID 11 are never edited, so no invalidation makes its walks stale.
  rctx[1].groot = rctx[0].groot;
  for (int k = 0; k < rctx.size(); k++)
    for (int j = 0; j < 12; j++) begin
      bit [1:0] gs = ($urandom % 6 == 0) ? SIZE_1G : (($urandom % 4 == 0) ? SIZE_2M : SIZE_4K);
      bit [1:0] ss = ($urandom % 4 == 0) ? SIZE_2M : SIZE_4K;
      random_map(rctx[k], region(1 + j + 16 * k) + (48'(j) << 21) + (48'(k) << 12), gs, ss,
                 $urandom % 6 == 0, k != 7);
    end

  // Poisoned, refused, contended and stalled words on pages of their own.
  // The stalled page of VMID 201 is made stale by the edits, so its walks
  // may restart until the read returns, and it is not counted.
  error_map(rctx[0], 0, CAUSE_BUS_ERROR, 0);
  error_map(rctx[0], 1, CAUSE_BUS_ERROR, 1);
  error_map(rctx[0], 2, CAUSE_BUS_ERROR, 2);
  error_map(rctx[4], 3, CAUSE_BUS_ERROR, 0);
  error_map(rctx[3], 4, CAUSE_NO_EXCL, 0);
  error_map(rctx[4], 5, CAUSE_RETRY, 0);
  error_map(rctx[2], 6, CAUSE_TIMEOUT, 0, 0);
  error_map(rctx[7], 7, CAUSE_TIMEOUT, 0);
  model.allow_bus_error = 1;
  model.allow_timeout = 1;
  model.allow_retry = 1;
  model.allow_no_excl = 1;
  model.slow_memory = 0;
  model.num_slices = NUM_SLICES;
  model.num_walkers = NUM_WALKERS;
  random_setup();
  mem.log_edits = 1;
  mem.break_percent = 5;
  u_mem.ready_percent = 70;
  u_mem.max_latency = 40;
  inv_eager = 1;
  random_active = 1;
  $display("random: %0d mappings, %0d error pages, %0d cycles, %0d resets, %0d lookups queued per port, an edit every %0d cycles",
           rmaps.size(), emaps.size(), cycles, resets, depth, edit_gap);
  start_cycle = cycle;
  start_responses = responses;
  fork
    begin
      for (int t = 0; t < cycles; t += 4) begin
        if (t > 0 && t % 5000 == 0)
          $display("random: cycle %0d of %0d, %0d answers, %0d edits, %0d resets", t, cycles,
                   responses - start_responses, edits, resets_done);
        for (int p = 0; p < NUM_PORTS; p++) begin
          ctx_t cur;
          int own[$];
          int near[$];
          if (lk_q[p].size() >= depth) continue;

          // VAs of the core's own address space, and a few of the other
          // address spaces of its mode and VMID
          cur = active[p/3];
          foreach (rmaps[i])
          if (same_space(rmaps[i].ctx, cur)) own.push_back(i);
          else if (rmaps[i].ctx.mode == cur.mode && rmaps[i].ctx.vmid == cur.vmid) near.push_back(i);
          if (own.size() == 0) continue;
          while (lk_q[p].size() < depth) begin
            rmap_t m = rmaps[own[$urandom%own.size()]];
            bit [47:0] base;
            bit [47:0] va;
            if (near.size() > 0 && $urandom % 8 == 0) begin
              m = rmaps[near[$urandom%near.size()]];
              cross_lookups++;
            end
            base = m.frag[0];
            if (m.frags > 1 && $urandom % 2 == 0) begin
              base = m.frag[$urandom%m.frags];
              frag_lookups++;
            end
            va = (base & ~size_mask(m.s2size)) | ($urandom & size_mask(m.s2size) & 48'h3_FFF8);
            if ($urandom % 32 == 0) va = va ^ 48'h0000_0010_0000;
            void'(issue(
                p, va, $urandom % 5 == 0, $urandom % 10 == 0, ($urandom % 4 == 0) ? $urandom % 5 : 0
            ));
          end
        end
        repeat (4) @(posedge clk);
      end
      random_active = 0;
    end

    // One lookup of an error page every 400 cycles
    begin
      int step = 0;
      while (random_active) begin
        repeat (400) @(posedge clk);
        if (random_active) random_error_lookup(step++);
      end
    end

    // Flush random cores with random masks, mask 0 included, at flush_rate per 1000 cycles
    begin
      while (random_active && flush_rate > 0) begin
        @(posedge clk);
        if ($urandom % 1000 < flush_rate) begin
          int n = ($urandom % 4 == 0) ? 1 + $urandom % NUM_CORES : 1;
          bit spare[NUM_PORTS];

          // Spare the ports of open error-page lookups, because a timeout takes
          // thousands of cycles and would almost always be cancelled
          foreach (elooks[k]) if (!seq_done.exists(elooks[k].seq)) spare[elooks[k].port] = 1;
          for (int k = 0; k < n; k++) begin
            int core = $urandom % NUM_CORES;
            bit [2:0] mask = 3'($urandom % 8);
            for (int j = 0; j < 3; j++) if (spare[3*core+j]) mask[j] = 0;
            flush_nb(core, mask);
          end
        end
      end
    end

    // Record the address space of each error-page lookup once it is accepted
    begin
      while (random_active) begin
        @(posedge clk);
        random_resolve();
      end
    end

    begin
      for (int t = 0; random_active; t += edit_gap) begin
        repeat (edit_gap) @(posedge clk);
        if (!random_active) break;

        // Reset in mid-traffic at evenly spread points
        if (resets_done < resets && t >= (resets_done + 1) * cycles / (resets + 1)) begin
          while (ctx_busy) @(posedge clk);
          ctx_busy = 1;
          $display("random: reset at cycle %0d with %0d lookups and %0d invalidations outstanding",
                   cycle, outstanding, inv_outstanding);
          do_reset(3 + $urandom % 4);
          resets_done++;
          random_setup();
          ctx_busy = 0;
          continue;
        end
        random_edit();
        edits++;
        if ($urandom % 3 == 0) begin
          random_switch($urandom % NUM_CORES, rctx[$urandom%rctx.size()]);
          switches++;
        end
        if ($urandom % 10 == 0) begin
          void'(invalidate_nb($urandom % NUM_CORES, 4'(8 + $urandom % 8), 48'(region(300)), 0, 0));
          reserved++;
        end
      end
    end
  join
  wait_idle(200000);
  $display("random: %0d edits, %0d context switches, %0d reserved commands, %0d resets", edits,
           switches, reserved, resets_done);
  $display("random: %0d lookups into other address spaces, %0d into extra stage-2 pages, %0d error-page lookups, %0d lost exclusive pairs forced",
           cross_lookups, frag_lookups, elooks.size(), mem.break_count);
  $display("random: errors by cause: bus %0d, timeout %0d, retry %0d, no exclusive %0d",
           error_count_by_cause[CAUSE_BUS_ERROR], error_count_by_cause[CAUSE_TIMEOUT],
           error_count_by_cause[CAUSE_RETRY], error_count_by_cause[CAUSE_NO_EXCL]);
  foreach (fault_causes[k]) fault_causes[k] = 0;
  foreach (seq_rsp[k]) if (seq_rsp[k].status == STATUS_FAULT) fault_causes[seq_rsp[k].cause]++;
  $display("random: faults by cause: not present %0d, reserved %0d, read %0d, write %0d, execute %0d, user %0d",
           fault_causes[CAUSE_NOT_PRESENT], fault_causes[CAUSE_RESERVED],
           fault_causes[CAUSE_PERM_READ], fault_causes[CAUSE_PERM_WRITE],
           fault_causes[CAUSE_PERM_EXEC], fault_causes[CAUSE_PERM_USER]);
  random_error_check();
  if (flush_rate > 0) begin
    $display("random: %0d flushes, %0d lookups cancelled", flushes - start_flushes,
             cancels - start_cancels);
    if (flushes == start_flushes || cancels == start_cancels)
      fail("random: flushes were asked for, but none was made or none cancelled a lookup");
  end
  $display("PERF random_answers %0d in %0d cycles (%0d ok, %0d fault, %0d error), %0d from older table versions",
           responses - start_responses, cycle - start_cycle, resp_ok, resp_fault, resp_error,
           model.used_old);
endtask

// Keep every lookup port busy on warm pages
static task automatic keep_busy(bit [47:0] hot[$], int depth);
  while (random_running) begin
    for (int p = 0; p < NUM_PORTS; p++)
    while (lk_q[p].size() < depth)
    void'(issue(p, hot[$urandom%hot.size()] + 48'(($urandom % 512) * 8), 0, 0));
    @(posedge clk);
  end
endtask

// L1 hit latency and rate
static task automatic test_perf_l1();
  ctx_t n = make_nested(120, 1);
  bit [47:0] hot[$];
  longint start, stop;
  longint first_resp;
  int s[$];
  int max_lat = 0;
  longint count;
  for (int k = 0; k < 8; k++) begin
    hot.push_back(region(1 + k) + 48'h1000);
    map_va(n, hot[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
           1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  end
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  for (int p = 0; p < NUM_PORTS; p++) for (int k = 0; k < 8; k++) void'(issue(p, hot[k], 0, 0));
  wait_idle();
  $display("perf_l1: 2000 hits back to back on every port");
  for (int p = 0; p < NUM_PORTS; p++)
    for (int k = 0; k < 2000; k++) s.push_back(issue(p, hot[k%8] + 48'h10, 0, 0));
  wait_idle();
  start = 0;
  stop  = 0;
  foreach (s[k]) begin
    if (seq_latency.exists(s[k]) && seq_latency[s[k]] > max_lat) max_lat = seq_latency[s[k]];
    if (seq_accept.exists(s[k])) begin
      if (start == 0 || seq_accept[s[k]] < start) start = seq_accept[s[k]];
      if (seq_accept[s[k]] > stop) stop = seq_accept[s[k]];
    end
  end
  count = s.size();
  begin
    real rate = real'(count) / real'(NUM_PORTS) / real'(stop - start + 1);
    $display("PERF l1_hit_latency %0d cycles target 2", max_lat);
    $display("PERF l1_hit_rate %0.3f per_port_per_cycle target 1", rate);
    if (max_lat != 2) fail($sformatf("L1 hit latency %0d, target 2", max_lat));
    if (rate < 0.999) fail($sformatf("L1 hit rate %0.3f, target one per port per cycle", rate));
  end
endtask

// Pages spread over the L2 sets, so no page of the test is evicted
static function automatic bit [47:0] l2_page(int k);
  return region(1 + k) + 48'(k) * 48'h1_1000 + 48'h2000;
endfunction

// L2-hit fill latency, port idle and with hits every cycle
static task automatic test_perf_l2();
  ctx_t n = make_nested(121, 1);
  bit [47:0] hot = region(20) + 48'h1000;
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  int port = (NUM_CORES > 1) ? 4 : 0;
  int worst_idle = 0, worst_busy = 0;
  map_va(n, hot, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  for (int k = 0; k < 16; k++)
    map_va(n, l2_page(k), new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
           1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);

  // Fill the L2 from core 0's data port
  for (int k = 0; k < 16; k++) expect_ok(1, l2_page(k), 0, 0, "fill L2");
  expect_ok(port, hot, 0, 0, "warm hot page");
  $display("perf_l2: L2 hits with the port idle");
  for (int k = 0; k < 8; k++) begin
    int s = issue(port, l2_page(k) + 48'h8, 0, 0);
    wait_seq(s);
    expect_rsp(s, STATUS_OK, CAUSE_NONE, "L2 hit");
    if (seq_latency[s] > worst_idle) worst_idle = seq_latency[s];
    $display("perf_l2: L2 hit on port %0d, latency %0d cycles, %0d AXI reads so far", port,
             seq_latency[s], u_mem.reads);
    repeat (5) @(posedge clk);
  end
  $display("perf_l2: L2 hits between hits on every cycle");
  for (int k = 8; k < 16; k++) begin
    int s;
    for (int j = 0; j < 6; j++) void'(issue(port, hot + 48'h8, 0, 0));
    s = issue(port, l2_page(k) + 48'h8, 0, 0);
    for (int j = 0; j < 12; j++) void'(issue(port, hot + 48'h10, 0, 0));
    wait_seq(s);
    expect_rsp(s, STATUS_OK, CAUSE_NONE, "L2 hit under hits");
    if (seq_latency[s] > worst_busy) worst_busy = seq_latency[s];
    wait_idle();
  end
  $display("PERF l2_fill_latency_idle %0d cycles target 9", worst_idle);
  $display("PERF l2_fill_latency_busy %0d cycles target 9", worst_busy);
  if (worst_idle > 9)
    fail($sformatf("L2-hit fill latency %0d with the port idle, target 9", worst_idle));
  if (worst_busy > 9)
    fail($sformatf("L2-hit fill latency %0d with hits every cycle, target 9", worst_busy));
endtask

// Build a 64 MiB guest footprint of 4 KiB pages over randomly placed host pages
static function automatic void walk_footprint(ctx_t n, bit [47:0] va_base, bit [47:0] ipa_base,
                                       bit [47:0] pa_base, int pages, bit set_ad, ref int order[$]);
  bit used_pa[int];
  build.table_a  = set_ad;
  build.table_af = set_ad;
  for (int i = 0; i < pages; i++) begin
    int r;
    do r = $urandom % (1 << 24); while (used_pa.exists(r));
    used_pa[r] = 1;
    build.guest_map(1, n.s2root, n.groot, va_base + 48'(i) * 48'h1000, ipa_base + 48'(i) * 48'h1000,
                    SIZE_4K, build.gattr(1, 1, 0, 0, 0, 0, set_ad, set_ad));
    map_s2(n, ipa_base + 48'(i) * 48'h1000, pa_base + 48'(r) * 48'h1000, SIZE_4K, build.hattr(
           1, 1, 1, 1, 0, MT_WB, set_ad));
    order.push_back(i);
  end
  order.shuffle();
endfunction

// Walks completed per 100 cycles and hits per fetch port per cycle over one window
static task automatic walk_window(bit [47:0] va_base, bit [47:0] hot, int window, ref int order[$],
                           output real walk_rate, output real hit_rate, output int walks);
  longint start, stop;
  int walk_ports[$];
  int seqs[$];
  int hit_seqs[$];
  int hits[NUM_CORES];

  // Warm the walk caches
  for (int k = 0; k < 64; k++)
    void'(issue(1 + 3 * (k % NUM_CORES), va_base + 48'(order.pop_front()) * 48'h1000, 0, 0));
  for (int c = 0; c < NUM_CORES; c++) void'(issue(3 * c, hot, 0, 0));
  wait_idle();

  // Fresh pages on the data ports, hits on the fetch ports
  for (int c = 0; c < NUM_CORES; c++) begin
    walk_ports.push_back(3 * c + 1);
    walk_ports.push_back(3 * c + 2);
    hits[c] = 0;
    for (int k = 0; k < 2; k++) hit_seqs.push_back(issue(3 * c, hot + 48'h40, 0, 0));
  end
  @(posedge clk);
  start = cycle;
  while (cycle - start < window) begin
    foreach (walk_ports[k])
    if (lk_q[walk_ports[k]].size() < 2 && order.size() > 0)
      seqs.push_back(issue(walk_ports[k], va_base + 48'(order.pop_front()) * 48'h1000, 0, 0));
    for (int c = 0; c < NUM_CORES; c++)
    while (lk_q[3*c].size() < 2) hit_seqs.push_back(issue(3 * c, hot + 48'h40, 0, 0));
    @(posedge clk);
  end
  stop = cycle;
  walks = 0;
  foreach (seqs[k])
    if (seq_done.exists(
            seqs[k]
        ) && seq_accept.exists(
            seqs[k]
        ) && seq_accept[seqs[k]] + seq_latency[seqs[k]] <= stop)
      walks++;
  walk_rate = 100.0 * real'(walks) / real'(stop - start);
  wait_idle(400000);

  // Count hits accepted strictly inside the window, so both edges are whole cycles
  foreach (hit_seqs[k]) begin
    int s = hit_seqs[k];
    if (seq_accept.exists(s) && seq_accept[s] > start && seq_accept[s] < stop &&
        seq_rsp.exists(s) && seq_rsp[s].status == STATUS_OK && seq_latency[s] == 2)
      hits[seq_port[s]/3]++;
  end
  hit_rate = 2.0;
  for (int c = 0; c < NUM_CORES; c++) begin
    real r = real'(hits[c]) / real'(stop - start - 1);
    if (r < hit_rate) hit_rate = r;
  end
endtask

// Nested walk throughput on a 64 MiB footprint with 60-cycle memory
static task automatic test_perf_walk();
  ctx_t n = make_nested(122, 1);
  bit [47:0] hot;
  int order[$];
  int window;
  int walks;
  real walk_rate, hit_rate;
  if (!$value$plusargs("window=%d", window)) window = 6000;
  $display("perf_walk: building 16384 guest pages over randomly placed host pages");
  walk_footprint(n, 48'h0000_4000_0000, 48'h0001_0000_0000, 48'h0040_0000_0000, 16384, 1, order);
  hot = region(40) + 48'h1000;
  map_va(n, hot, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
         1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  u_mem.fixed_latency = 60;
  u_mem.ready_percent = 100;

  $display("perf_walk: measuring over %0d cycles, A bits and access flags set", window);
  walk_window(48'h0000_4000_0000, hot, window, order, walk_rate, hit_rate, walks);
  $display("PERF walk_throughput %0.2f walks_per_100_cycles target 4 (%0d walks in %0d cycles)",
           walk_rate, walks, window);
  $display("PERF walk_hit_rate %0.3f per_port_per_cycle target 1 (lowest fetch port during the walks)",
           hit_rate);
  if (walk_rate < 4.0) fail("walk throughput below 4 per 100 cycles");
  if (hit_rate < 1.0)
    fail($sformatf("hits on the fetch ports fell to %0.3f per cycle while walks ran", hit_rate));

  // Same benchmark on tables whose A bits and access flags are clear
  $display("perf_walk: building a second footprint with A bits and access flags clear");
  order.delete();
  walk_footprint(n, 48'h0000_8000_0000, 48'h0002_0000_0000, 48'h0050_0000_0000, 16384, 0, order);
  $display("perf_walk: measuring over %0d cycles, every walk sets A and AF", window);
  walk_window(48'h0000_8000_0000, hot, window, order, walk_rate, hit_rate, walks);
  $display(
      "PERF walk_throughput_with_updates %0.2f walks_per_100_cycles (A bits and access flags clear, not the target's condition; %0d walks in %0d cycles)",
      walk_rate, walks, window);
  $display("perf_walk: lowest fetch-port hit rate during the update walks %0.3f per cycle",
           hit_rate);
  if (walks == 0) fail("no walk completed in the window with updates");
  build.table_a  = 1;
  build.table_af = 1;
  u_mem.fixed_latency = 0;
endtask

// Single-page invalidation latency under full lookup load with walks in flight
static task automatic test_perf_inv();
  ctx_t n = make_nested(123, 1);
  bit [47:0] hot[$];
  int worst_single = 0, worst_batch = 0;
  int seqs[$];
  for (int k = 0; k < 8; k++) begin
    hot.push_back(region(1 + k) + 48'h1000);
    map_va(n, hot[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
           1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  end
  for (int k = 0; k < 256; k++)
    map_va(n, region(20) + 48'(k) * 48'h1000, new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K,
           build.gattr(), build.hattr());
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  u_mem.fixed_latency = 60;
  random_running = 1;
  fork
    keep_busy(hot, 4);
  join_none
  repeat (200) @(posedge clk);
  $display("perf_inv: single INVLPGs with every port busy and walks in flight");
  for (int r = 0; r < 10; r++) begin
    int s;
    for (int c = 0; c < NUM_CORES; c++)
    void'(issue(3 * c + 1, region(20) + 48'($urandom % 256) * 48'h1000, 0, 0));
    repeat (30) @(posedge clk);
    s = invalidate_nb(r % NUM_CORES, INV_GUEST_VA, region(30) + 48'(r) * 48'h1000, n.pcid, n.vmid);
    wait_inv(s);
    if (inv_latency[s] > worst_single) worst_single = inv_latency[s];
    repeat (50) @(posedge clk);
  end
  $display("perf_inv: one INVLPG from every core in one cycle");
  for (int r = 0; r < 5; r++) begin
    seqs.delete();
    repeat (30) @(posedge clk);
    @(negedge clk);
    for (int c = 0; c < NUM_CORES; c++)
    seqs.push_back(invalidate_nb(
                   c, INV_GUEST_VA, region(31) + 48'(r * 8 + c) * 48'h1000, n.pcid, n.vmid));
    foreach (seqs[k]) wait_inv(seqs[k]);
    foreach (seqs[k]) if (inv_latency[seqs[k]] > worst_batch) worst_batch = inv_latency[seqs[k]];
    repeat (50) @(posedge clk);
  end
  random_running = 0;
  wait_idle(400000);
  u_mem.fixed_latency = 0;
  $display("PERF inv_latency_single %0d cycles target 48", worst_single);
  $display("PERF inv_latency_%0d_at_once %0d cycles target 48", NUM_CORES, worst_batch);
  if (worst_single > 48)
    fail($sformatf("single-page invalidation took %0d cycles, target 48", worst_single));
  if (worst_batch > 48)
    fail($sformatf("invalidations issued together took up to %0d cycles, target 48", worst_batch));
endtask

// Saturating L2-hit load with six back-to-back PCID flushes
static task automatic test_sat_pcid();
  ctx_t n = make_nested(124, 1);
  bit [47:0] pages[$];
  int seqs[$];
  int worst = 0;
  for (int k = 0; k < 96; k++) begin
    pages.push_back(region(1 + k % 8) + 48'(k) * 48'h1000);
    map_va(n, pages[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
           1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  end
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  foreach (pages[k]) void'(issue(1, pages[k], 0, 0));
  wait_idle();
  $display("sat_pcid: L1-missing, L2-hitting loads on every data port, six PCID flushes");
  random_running = 1;
  fork
    keep_busy(pages, 4);
  join_none
  repeat (100) @(posedge clk);
  for (int r = 0; r < 6; r++)
    seqs.push_back(invalidate_nb(0, INV_GUEST_PCID, 0, 12'(r + 1), n.vmid));
  foreach (seqs[k]) wait_inv(seqs[k], 20000);
  foreach (seqs[k])
    if (inv_latency.exists(seqs[k]) && inv_latency[seqs[k]] > worst) worst = inv_latency[seqs[k]];
  random_running = 0;
  wait_idle();
  $display("sat_pcid: worst PCID flush completion %0d cycles", worst);
endtask

// INVLPG storm on unrelated VAs with walks in flight, no timeout
static task automatic test_inv_storm();
  ctx_t n = make_nested(125, 1);
  int seqs[$];
  int c1 = (NUM_CORES > 1) ? 1 : 0;
  for (int k = 0; k < 64; k++)
    map_va(n, region(1 + k % 4) + 48'(k) * 48'h1000, new_ipa_chunk(), new_pa_chunk(), SIZE_4K,
           SIZE_4K, build.gattr(), build.hattr());
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  reg_write(REG_WALK_TIMEOUT, 4000);
  u_mem.fixed_latency = 60;
  $display("inv_storm: 64 walks in flight, INVLPGs on other VAs every few cycles");
  for (int k = 0; k < 64; k++)
    seqs.push_back(issue(
                   3 * (k % NUM_CORES) + 1 + (k % 2), region(1 + k % 4) + 48'(k) * 48'h1000, 0, 0));
  for (int r = 0; r < 400; r++) begin
    void'(invalidate_nb(c1, INV_GUEST_VA, region(100) + 48'(r) * 48'h1000, n.pcid, n.vmid));
    repeat (8) @(posedge clk);
  end
  foreach (seqs[k]) wait_seq(seqs[k]);
  foreach (seqs[k]) expect_rsp(seqs[k], STATUS_OK, CAUSE_NONE, "walk under an INVLPG storm");
  u_mem.fixed_latency = 0;
  reg_write(REG_WALK_TIMEOUT, RESET_WALK_TIMEOUT);
endtask

// Invalidations from several cores land next to the ends of batches while
// fills and walks of older epochs are still on their way
static bit [47:0] gate_pages[$];
static bit [47:0] gate_ipa;
static int gate_worst;
static int gate_done;

static task automatic inv_stream(int core, ctx_t n, int count);
  for (int r = 0; r < count; r++) begin
    int s;
    bit [47:0] va;
    if ($urandom % 2 == 0) begin
      va = gate_pages[$urandom%gate_pages.size()];
      @(negedge clk);
      map_s2(n, gate_ipa, new_pa_chunk(), SIZE_4K, build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
      build.guest_map(1, n.s2root, n.groot, va, gate_ipa, SIZE_4K, build.gattr(
                      1, 1, 0, 0, 0, 0, 1, 1));
      gate_ipa += 48'h1000;
    end else va = region(60 + core) + 48'(r) * 48'h1000;
    s = invalidate_nb(core, INV_GUEST_VA, va, n.pcid, n.vmid);
    wait_inv(s);
    if (inv_latency.exists(s) && inv_latency[s] > gate_worst) gate_worst = inv_latency[s];
    repeat ($urandom % 16) @(posedge clk);
  end
  gate_done++;
endtask

static task automatic test_old_fill_gate();
  ctx_t n = make_nested(126, 1);
  bit [47:0] fresh[$];
  int streams = (NUM_CORES < 3) ? NUM_CORES : 3;
  int count;
  if (!$value$plusargs("commands=%d", count)) count = 150;
  gate_ipa = new_ipa_chunk();
  gate_worst = 0;
  gate_done = 0;
  for (int k = 0; k < 128; k++) begin
    gate_pages.push_back(region(1 + k % 8) + 48'(k) * 48'h1000);
    map_va(n, gate_pages[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
           1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  end
  for (int k = 0; k < 512; k++) begin
    fresh.push_back(region(20 + k % 4) + 48'(k) * 48'h1000);
    map_va(n, fresh[k], new_ipa_chunk(), new_pa_chunk(), SIZE_4K, SIZE_4K, build.gattr(
           1, 1, 0, 0, 0, 0, 1, 1), build.hattr(1, 1, 1, 1, 0, MT_WB, 1));
  end
  for (int c = 0; c < NUM_CORES; c++) set_ctx(c, n);
  $display("old_fill_gate: warm the L2 with 128 pages, more than an L1 holds");
  foreach (gate_pages[k]) void'(issue(1 + 3 * (k % NUM_CORES), gate_pages[k], 0, 0));
  wait_idle();

  // L2-hit fills on every port, walks on fresh pages, commands from several cores
  mem.log_edits = 1;
  u_mem.fixed_latency = 60;
  u_mem.ready_percent = 100;
  random_running = 1;
  fork
    keep_busy(gate_pages, 3);
  join_none
  fork
    begin
      while (random_running) begin
        for (int c = 0; c < NUM_CORES; c++)
        if (lk_q[3*c+2].size() < 6) void'(issue(3 * c + 2, fresh[$urandom%fresh.size()] + 48'h8, 0, 0));
        repeat (4) @(posedge clk);
      end
    end
  join_none
  $display("old_fill_gate: %0d streams of %0d INVLPGs, half of them remapping a busy page", streams,
           count);
  for (int c = 0; c < streams; c++) begin
    automatic int core = c;
    fork
      inv_stream(core, n, count);
    join_none
  end
  while (gate_done < streams) @(posedge clk);
  random_running = 0;
  wait_idle(400000);
  u_mem.fixed_latency = 0;
  $display("old_fill_gate: worst INVLPG completion %0d cycles", gate_worst);
  if (gate_worst > 48) fail($sformatf("an INVLPG took %0d cycles, the bound is 48", gate_worst));
endtask

static task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "modes": test_modes();
    "1g_over_4k": test_1g_over_4k();
    "faults": test_faults();
    "ad_update": test_ad_update();
    "poison": test_poison();
    "timeout": test_timeout();
    "inv_types": test_inv_types();
    "merge_ld_st": test_merge_ld_st();
    "merge_user_sup": test_merge_user_sup();
    "merge_cores": test_merge_cores();
    "race_global": test_race_global();
    "global_repoint": test_global_repoint();
    "ctx_switch": test_ctx_switch();
    "shared_pcid0": test_shared_pcid0();
    "s2_ipa_table": test_s2_ipa_table();
    "s2_ipa_block": test_s2_ipa_block();
    "sdn_mid_walk": test_sdn_mid_walk();
    "reset": test_reset();
    "regs": test_regs();
    "ras_flip": test_ras_flip();
    "random": test_random();
    "perf_l1": test_perf_l1();
    "perf_l2": test_perf_l2();
    "perf_walk": test_perf_walk();
    "perf_inv": test_perf_inv();
    "sat_pcid": test_sat_pcid();
    "inv_storm": test_inv_storm();
    "old_fill_gate": test_old_fill_gate();
    "sdn_ctx_switch": test_sdn_ctx_switch();
    "bound_stress": test_bound_stress();
    "axi_stall": test_axi_stall();
    "ras_count": test_ras_count();
    "slow_read": test_slow_read();
    "wc_inv_sweep": test_wc_inv_sweep();
    "s2_root_move": test_s2_root_move();
    default: begin
      fail({"unknown test ", name});
    end
  endcase
endtask
