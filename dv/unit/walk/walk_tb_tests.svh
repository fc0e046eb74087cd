// Walker directed and random tests, included in tb_walk

// Address regions: each mapping takes its own 1 GiB VA, IPA and PA region
int va_region = 1024;
int fault_l0 = 4;
int ipa_region = 16;
int pa_region = 64;

function automatic bit [35:0] new_va(int size);
  bit [35:0] base = 36'(va_region) << 18;
  va_region++;
  return base | (36'($urandom) & 36'h3ffff & ~size_mask(size));
endfunction

// A VA in a fresh 512 GiB region, so no walk cache holds any of its levels
function automatic bit [35:0] new_fault_va(int size);
  bit [35:0] base = 36'(fault_l0) << 27;
  fault_l0++;
  return base | (36'($urandom) & 36'h7ffffff & ~size_mask(size));
endfunction

function automatic bit [35:0] new_ipa(int size);
  bit [35:0] base = 36'(ipa_region) << 18;
  ipa_region++;
  return base | (36'($urandom) & 36'h3ffff & ~size_mask(size));
endfunction

function automatic bit [35:0] new_pa(int size);
  bit [35:0] base = 36'(pa_region) << 18;
  pa_region++;
  return base | (36'($urandom) & 36'h3ffff & ~size_mask(size));
endfunction

// A 4 KiB page inside a page of the given size
function automatic bit [35:0] within_page(bit [35:0] base, int size);
  return base | (36'($urandom) & size_mask(size));
endfunction

function automatic bit [63:0] rand_host_attr(bit s2);
  bit [63:0] a = 64'h1;
  a[2]   = $urandom_range(0, 3) != 0;
  a[3]   = $urandom_range(0, 1);
  a[4]   = $urandom_range(0, 1);
  a[5]   = s2 ? 1'b0 : 1'($urandom_range(0, 1));
  a[6]   = s2 ? 1'b0 : 1'($urandom_range(0, 1));
  a[9:7] = 3'($urandom_range(0, 4));
  a[10]  = $urandom_range(0, 1);
  return a;
endfunction

function automatic bit [63:0] rand_guest_flags();
  bit [63:0] f = 64'h1;
  f[1]  = $urandom_range(0, 3) != 0;
  f[2]  = $urandom_range(0, 1);
  f[3]  = $urandom_range(0, 1);
  f[4]  = $urandom_range(0, 3) == 0;
  f[5]  = $urandom_range(0, 1);
  f[6]  = $urandom_range(0, 1);
  f[8]  = $urandom_range(0, 3) == 0;
  f[63] = $urandom_range(0, 3) == 0;
  return f;
endfunction

// Mapping helpers, returning the VA page of the mapping
function automatic bit [35:0] map_host(int size, bit [63:0] attr);
  bit [35:0] va = new_va(size);
  hmap(hctx.s1root, va, new_pa(size), size, attr);
  return va;
endfunction

// Nested: the guest page at gsize, backed by stage-2 pages of ssize. A
// splintered page gets only a few stage-2 chunks, and their VA pages are kept.
bit [35:0] good_pages[bit [35:0]][$];

function automatic bit [35:0] map_nested_at(ctx_t c, bit [35:0] va, int gsize, int ssize,
                                            bit [63:0] gflags, bit [63:0] s2attr, int chunks = 4);
  bit [35:0] ipa = new_ipa(gsize > ssize ? gsize : ssize);
  g_s2root = c.s2root;
  g_nested = 1;
  gmap(c.s1root, va, ipa, gsize, gflags);
  if (ssize >= gsize) begin
    hmap(c.s2root, ipa, new_pa(ssize), ssize, s2attr);
  end else begin
    bit [35:0] gbase = ipa & ~size_mask(gsize);
    for (int k = 0; k < chunks; k++) begin
      bit [35:0] part = within_page(gbase, gsize) & ~size_mask(ssize);
      hmap(c.s2root, part, new_pa(ssize), ssize, s2attr);
      good_pages[va].push_back((va & ~size_mask(gsize)) | ((part - gbase) & size_mask(gsize
                               )) | (36'($urandom) & size_mask(ssize)));
    end
  end
  return va;
endfunction

function automatic bit [35:0] map_nested(int gsize, int ssize, bit [63:0] gflags,
                                         bit [63:0] s2attr);
  return map_nested_at(nctx, new_va(gsize), gsize, ssize, gflags, s2attr);
endfunction

function automatic bit [35:0] map_s2off(int size, bit [63:0] gflags);
  bit [35:0] va = new_va(size);
  g_nested = 0;
  gmap(octx.s1root, va, new_pa(size), size, gflags);
  return va;
endfunction

// A 4 KiB page of a nested mapping that stage 2 maps
function automatic bit [35:0] mapped_page(ctx_t c, bit [35:0] va, int gsize);
  if (good_pages.exists(va)) return good_pages[va][$urandom_range(0, good_pages[va].size()-1)];
  return within_page(va, gsize);
endfunction

// Run one walk alone and check that a fault writes nothing
task automatic single(ctx_t c, bit [35:0] vpn, int acc, bit user, int want_cause = -1,
                      int expect_err = 0);
  ref_t r = ref_walk(c.mode, c.s1root, c.s2root, vpn, acc, user);
  snap = store.words;
  if (want_cause >= 0 && !(r.status == 1 && r.cause == want_cause[3:0]))
    fail($sformatf(
         "test setup: vpn %h gives status %0d cause %0d, wanted cause %0d",
         vpn,
         r.status,
         r.cause,
         want_cause
         ));
  issue(c, vpn, acc, user, -1, expect_err);
  drain();
  if ((r.status == 1 || expect_err != 0) && snap_diff() != 0)
    fail($sformatf("walk of vpn %h that ended in a fault or error changed memory", vpn));
endtask

// Every mode and every page-size pair
task automatic t_modes();
  $display("modes: host walks");
  for (int size = 0; size < 3; size++) begin
    for (int k = 0; k < 4; k++) begin
      bit [35:0] va = map_host(size, rand_host_attr(0));
      for (int j = 0; j < 4; j++)
      issue(hctx, within_page(va, size), $urandom_range(0, 2), 1'($urandom));
    end
  end
  drain();
  $display("modes: nested walks, every guest and stage-2 size");
  for (int gs = 0; gs < 3; gs++) begin
    for (int ss = 0; ss < 3; ss++) begin
      for (int k = 0; k < 3; k++) begin
        bit [63:0] s2a = rand_host_attr(1);
        bit [35:0] va;
        s2a[2] = 1;
        va = map_nested(gs, ss, rand_guest_flags(), s2a);
        for (int j = 0; j < 4; j++)
        issue(nctx, mapped_page(nctx, va, gs), $urandom_range(0, 2), 1'($urandom));
      end
    end
  end
  drain();
  $display("modes: 1 GiB guest page over 4 KiB stage-2 pages");
  begin
    bit [35:0] va = map_nested(2, 0, GL_ALL, HL_S2);
    for (int j = 0; j < 4; j++) begin
      bit [35:0] p = mapped_page(nctx, va, 2);
      ref_t r = ref_walk(1, nctx.s1root, nctx.s2root, p, 1, 0);
      if (r.status != 0 || r.size != 0 || r.gsize != 2) fail("1 GiB over 4 KiB setup");
      issue(nctx, p, 1, 0);
    end
  end
  drain();
  $display("modes: stage 2 off");
  for (int size = 0; size < 3; size++) begin
    for (int k = 0; k < 4; k++) begin
      bit [35:0] va = map_s2off(size, rand_guest_flags());
      for (int j = 0; j < 4; j++)
      issue(octx, within_page(va, size), $urandom_range(0, 2), 1'($urandom));
    end
  end
  drain();
endtask

// Every fault cause in each format, one walk at a time
task automatic t_faults();
  bit [35:0] va;
  bit [35:0] tbl;
  bit [63:0] d;
  bit [47:0] a;
  $display("faults: host format");
  single(hctx, new_fault_va(0), 1, 0, 1);
  va = new_fault_va(0);
  hmap(hctx.s1root, va, new_pa(0), 0, HL_RWXU);
  single(hctx, va ^ 36'h1, 1, 0, 1);
  va = new_fault_va(0);
  hmap(hctx.s1root, va, new_pa(0), 0, HL_RWXU | (64'h1 << 50));
  single(hctx, va, 1, 0, 2);
  va = new_fault_va(0);
  hmap(hctx.s1root, va, new_pa(0), 0, HL_RWXU | (64'h1 << 11));
  single(hctx, va, 1, 0, 2);
  va = new_fault_va(0);
  hmap(hctx.s1root, va, new_pa(0), 0, HL_RWXU);
  a = {hctx.s1root, idx(va, 0), 3'b000};
  mwr(a, mrd(a) & ~64'h2);
  single(hctx, va, 1, 0, 2);
  va = new_fault_va(0);
  hmap(hctx.s1root, va, new_pa(0), 0, HL_RWXU);
  a = hleaf_addr(hctx.s1root, va);
  mwr(a, mrd(a) & ~64'h2);
  single(hctx, va, 1, 0, 2);
  va = new_fault_va(2);
  hmap(hctx.s1root, va, new_pa(2), 2, HL_RWXU);
  a = hleaf_addr(hctx.s1root, va);
  mwr(a, mrd(a) | (64'h1 << 13));
  single(hctx, within_page(va, 2), 1, 0, 2);
  va = new_fault_va(1);
  hmap(hctx.s1root, va, new_pa(1), 1, HL_RWXU);
  a = hleaf_addr(hctx.s1root, va);
  mwr(a, mrd(a) | (64'h1 << 12));
  single(hctx, within_page(va, 1), 1, 0, 2);
  va = new_fault_va(0);
  hmap(hctx.s1root, va, new_pa(0), 0, (HL_RWXU & ~64'h380) | (64'h5 << 7));
  single(hctx, va, 1, 0, 2);
  va = new_fault_va(0);
  hmap(hctx.s1root, va, new_pa(0), 0, HL_RWXU & ~64'h20);
  single(hctx, va, 1, 1, 6);
  single(hctx, va, 1, 0);
  va = new_fault_va(0);
  hmap(hctx.s1root, va, new_pa(0), 0, HL_RWXU & ~64'h8);
  single(hctx, va, 2, 0, 4);
  va = new_fault_va(0);
  hmap(hctx.s1root, va, new_pa(0), 0, HL_RWXU & ~64'h10);
  single(hctx, va, 0, 0, 5);
  va = new_fault_va(0);
  hmap(hctx.s1root, va, new_pa(0), 0, HL_RWXU & ~64'h4);
  single(hctx, va, 1, 0, 3);
  single(hctx, va, 2, 0);

  $display("faults: guest format, nested");
  for (int l = 0; l < 4; l++) begin
    va = new_fault_va(0);
    void'(map_nested_at(nctx, va, 0, 0, GL_ALL, HL_S2));
    use_nested();
    tbl = gtable_of(nctx.s1root, va, l);
    d   = grd(tbl, idx(va, l));
    gwr(tbl, idx(va, l), d & ~64'h1);
    single(nctx, va, 1, 0, 1);
    va = new_fault_va(0);
    void'(map_nested_at(nctx, va, 0, 0, GL_ALL, HL_S2));
    use_nested();
    tbl = gtable_of(nctx.s1root, va, l);
    d   = grd(tbl, idx(va, l));
    gwr(tbl, idx(va, l), d | (64'h1 << (48 + l)));
    single(nctx, va, 1, 0, 2);
  end
  va = new_fault_va(0);
  void'(map_nested_at(nctx, va, 0, 0, GL_ALL, HL_S2));
  use_nested();
  d = grd(nctx.s1root, idx(va, 0));
  gwr(nctx.s1root, idx(va, 0), d | 64'h80);
  single(nctx, va, 1, 0, 2);
  va = new_fault_va(2);
  void'(map_nested_at(nctx, va, 2, 2, GL_ALL, HL_S2));
  use_nested();
  tbl = gtable_of(nctx.s1root, va, 1);
  gwr(tbl, idx(va, 1), grd(tbl, idx(va, 1)) | (64'h1 << 13));
  single(nctx, within_page(va, 2), 1, 0, 2);
  va = new_fault_va(1);
  void'(map_nested_at(nctx, va, 1, 1, GL_ALL, HL_S2));
  use_nested();
  tbl = gtable_of(nctx.s1root, va, 2);
  gwr(tbl, idx(va, 2), grd(tbl, idx(va, 2)) | (64'h1 << 20));
  single(nctx, within_page(va, 1), 1, 0, 2);
  va = new_fault_va(0);
  void'(map_nested_at(nctx, va, 0, 0, GL_ALL & ~64'h4, HL_S2));
  single(nctx, va, 1, 1, 6);
  va = new_fault_va(0);
  void'(map_nested_at(nctx, va, 0, 0, GL_ALL, HL_S2));
  use_nested();
  tbl = gtable_of(nctx.s1root, va, 1);
  gwr(tbl, idx(va, 1), grd(tbl, idx(va, 1)) & ~64'h2);
  single(nctx, va, 2, 0, 4);
  single(nctx, va, 1, 0);
  va = new_fault_va(0);
  void'(map_nested_at(nctx, va, 0, 0, GL_ALL, HL_S2));
  use_nested();
  tbl = gtable_of(nctx.s1root, va, 2);
  gwr(tbl, idx(va, 2), grd(tbl, idx(va, 2)) | (64'h1 << 63));
  single(nctx, va, 0, 0, 5);

  $display("faults: stage 2 of guest table pages");
  for (int l = 0; l < 4; l++) begin
    ctx_t c = nctx;
    use_nested();
    c.s1root = alloc_gtable();
    va = new_fault_va(0);
    void'(map_nested_at(c, va, 0, 0, GL_ALL, HL_S2));
    tbl = gtable_of(c.s1root, va, l);
    a   = hleaf_addr(c.s2root, tbl);
    mwr(a, 64'd0);
    single(c, va, 1, 0, 1);
    c.s1root = alloc_gtable();
    va = new_fault_va(0);
    void'(map_nested_at(c, va, 0, 0, GL_ALL, HL_S2));
    tbl = gtable_of(c.s1root, va, l);
    a   = hleaf_addr(c.s2root, tbl);
    mwr(a, mrd(a) | (64'h1 << 11));
    single(c, va, 1, 0, 2);
    c.s1root = alloc_gtable();
    va = new_fault_va(0);
    void'(map_nested_at(c, va, 0, 0, GL_ALL, HL_S2));
    tbl = gtable_of(c.s1root, va, l);
    a   = hleaf_addr(c.s2root, tbl);
    mwr(a, mrd(a) & ~64'h4);
    single(c, va, 1, 0, 3);
  end

  $display("faults: stage 2 of the final IPA");
  va = new_fault_va(0);
  void'(map_nested_at(nctx, va, 0, 0, GL_ALL, HL_S2));
  begin
    ref_t ok = ref_walk(1, nctx.s1root, nctx.s2root, va, 1, 0);
    bit [35:0] ipa;
    use_nested();
    tbl = gtable_of(nctx.s1root, va, 3);
    ipa = grd(tbl, idx(va, 3)) >> 12;
    a   = hleaf_addr(nctx.s2root, ipa);
    if (ok.status != 0) fail("final IPA setup");
    mwr(a, mrd(a) & ~64'h8);
    single(nctx, va, 2, 0, 4);
    mwr(a, (mrd(a) | 64'h8) & ~64'h10);
    single(nctx, va, 0, 0, 5);
    mwr(a, (mrd(a) | 64'h18) & ~64'h4);
    single(nctx, va, 1, 0, 3);
  end
  va = new_fault_va(0);
  void'(map_nested_at(nctx, va, 0, 0, GL_ALL, HL_S2 | (64'h2 << 7)));
  single(nctx, va, 1, 0, 2);
  va = new_fault_va(0);
  void'(map_nested_at(nctx, va, 0, 2, GL_ALL, HL_S2));
  begin
    bit [35:0] ipa;
    use_nested();
    tbl = gtable_of(nctx.s1root, va, 3);
    ipa = grd(tbl, idx(va, 3)) >> 12;
    a   = hleaf_addr(nctx.s2root, ipa);
    mwr(a, 64'd0);
    single(nctx, va, 1, 0, 1);
  end

  $display("faults: update permission of guest table pages");
  for (int l = 0; l < 4; l++) begin
    ctx_t c = nctx;
    use_nested();
    c.s1root = alloc_gtable();
    va = new_fault_va(0);
    void'(map_nested_at(c, va, 0, 0, GL_ALL, HL_S2));
    tbl = gtable_of(c.s1root, va, l);
    gwr(tbl, idx(va, l), grd(tbl, idx(va, l)) & ~64'h20);
    a = hleaf_addr(c.s2root, tbl);
    mwr(a, mrd(a) & ~64'h8);
    single(c, va, 1, 0, 4);
  end
  begin
    ctx_t c = nctx;
    use_nested();
    c.s1root = alloc_gtable();
    va = new_fault_va(0);
    void'(map_nested_at(c, va, 0, 0, GL_ALL & ~64'h40, HL_S2));
    tbl = gtable_of(c.s1root, va, 3);
    a   = hleaf_addr(c.s2root, tbl);
    mwr(a, mrd(a) & ~64'h8);
    single(c, va, 1, 0);
    single(c, va, 2, 0, 4);
  end

  $display("faults: update permission of a table page held in the S1WC");
  begin
    ctx_t c = nctx;
    bit [35:0] va2;
    use_nested();
    c.s1root = alloc_gtable();
    va = new_fault_va(0);
    void'(map_nested_at(c, va, 0, 0, GL_ALL, HL_S2));
    tbl = gtable_of(c.s1root, va, 3);
    a   = hleaf_addr(c.s2root, tbl);
    mwr(a, mrd(a) & ~64'h8);
    single(c, va, 1, 0);
    va2 = va ^ 36'h1;
    begin
      bit [35:0] ipa = new_ipa(0);
      gwr(tbl, idx(va2, 3), {16'd0, ipa, 12'd0} | (GL_ALL & ~64'h20));
      hmap(c.s2root, ipa, new_pa(0), 0, HL_S2);
    end
    single(c, va2, 1, 0, 4);
  end

  $display("faults: stage 2 off");
  va = new_fault_va(0);
  g_nested = 0;
  gmap(octx.s1root, va, new_pa(0), 0, GL_ALL);
  single(octx, va ^ 36'h200, 1, 0, 1);
  va = new_fault_va(0);
  gmap(octx.s1root, va, new_pa(0), 0, GL_ALL | (64'h1 << 51));
  single(octx, va, 1, 0, 2);
  va = new_fault_va(0);
  gmap(octx.s1root, va, new_pa(0), 0, GL_ALL & ~64'h2);
  single(octx, va, 2, 0, 4);
  single(octx, va, 2, 1, 4);
endtask

// Accessed, dirty and access-flag updates
task automatic t_updates();
  bit [35:0] va;
  ctx_t c;
  int count0;
  $display("updates: nested store with every bit clear");
  use_nested();
  g_tbl_flags = 64'h7;
  g_tbl_s2attr = 64'h01c;
  c = nctx;
  c.s1root = alloc_gtable();
  va = new_va(0);
  void'(map_nested_at(c, va, 0, 0, 64'h7, 64'h21c));
  begin
    ref_t r = ref_walk(1, c.s1root, c.s2root, va, 2, 0);
    if (r.nupd != 10) fail($sformatf("update setup lists %0d updates, expected 10", r.nupd));
    count0 = u_mem.exclusive_writes;
    single(c, va, 2, 0);
    if (u_mem.exclusive_writes - count0 != 10)
      fail($sformatf("%0d exclusive writes, expected 10", u_mem.exclusive_writes - count0));
    if (ref_walk(1, c.s1root, c.s2root, va, 2, 0).nupd != 0) fail("bits left clear");
  end

  $display("updates: lost exclusive pairs are retried");
  c.s1root = alloc_gtable();
  va = new_va(0);
  void'(map_nested_at(c, va, 0, 0, 64'h7, 64'h21c));
  u_mem.lose_exclusive = 3;
  count0 = u_mem.exclusive_fails;
  single(c, va, 1, 0);
  if (u_mem.exclusive_fails - count0 != 3) fail("lost pairs were not retried");

  $display("updates: retries exhausted");
  c.s1root = alloc_gtable();
  va = new_va(0);
  void'(map_nested_at(c, va, 0, 0, 64'h7, 64'h21c));
  csr_retry_limit = 2;
  u_mem.lose_exclusive = 1000;
  count0 = ras_count;
  single(c, va, 1, 0, -1, 10);
  u_mem.lose_exclusive = 0;
  csr_retry_limit = 16;
  if (ras_count != count0 + 1 || last_ras[RASE_CLASS_LSB+:RAS_CLASS_W] != RAS_UPDATE)
    fail("no update event for exhausted retries");

  $display("updates: no exclusive support");
  c.s1root = alloc_gtable();
  va = new_va(0);
  void'(map_nested_at(c, va, 0, 0, 64'h7, 64'h21c));
  store.no_excl = 1;
  count0  = ras_count;
  single(c, va, 1, 0, -1, 11);
  store.no_excl = 0;
  if (ras_count != count0 + 1 || last_ras[RASE_CLASS_LSB+:RAS_CLASS_W] != RAS_UPDATE)
    fail("no update event for missing exclusive support");
  g_tbl_flags  = 64'h27;
  g_tbl_s2attr = 64'h41c;

  $display("updates: host access flag and stage-2-off A and D");
  va = map_host(0, HL_RWXU & ~64'h400);
  single(hctx, va, 1, 0);
  if (ref_walk(0, hctx.s1root, 0, va, 1, 0).nupd != 0) fail("host access flag left clear");
  g_tbl_flags = 64'h7;
  va = map_s2off(1, 64'h7);
  single(octx, within_page(va, 1), 2, 0);
  g_tbl_flags = 64'h27;
endtask

// A table edit between update pairs
task automatic t_edit();
  bit [35:0] va;
  bit [35:0] tbl1;
  bit [35:0] tbl3;
  bit [47:0] leaf;
  bit [63:0] edited;
  ctx_t c;
  int w0;
  $display("edit: clear P in the leaf after the level-1 A pair");
  use_nested();
  g_tbl_flags = 64'h7;
  c = nctx;
  c.s1root = alloc_gtable();
  va = new_va(0);
  void'(map_nested_at(c, va, 0, 0, 64'h7, HL_S2));
  g_tbl_flags = 64'h27;
  tbl1 = gtable_of(c.s1root, va, 1);
  tbl3 = gtable_of(c.s1root, va, 3);
  leaf = {ipa_to_pa(tbl3), idx(va, 3), 3'b000};
  issue(c, va, 2, 0);
  while (!grd(tbl1, idx(va, 1)) [5]) @(posedge clk);
  edited = mrd(leaf) & ~64'h1;
  mwr(leaf, edited);
  w0 = u_mem.exclusive_writes;
  drain();
  if (last_rec[RREC_STATUS_LSB+:STATUS_W] != STATUS_FAULT) fail("edited walk did not fault");
  if (mrd(leaf) != edited) fail("the faulting attempt wrote the leaf");
  if (u_mem.exclusive_writes - w0 > 1) fail("exclusive writes after the changed descriptor");
  for (int l = 0; l < 3; l++) begin
    bit [35:0] t = gtable_of(c.s1root, va, l);
    if (!grd(t, idx(va, l)) [5]) fail($sformatf("A bit of level %0d lost", l));
  end

  $display("edit: move the leaf to another page during the pairs");
  g_tbl_flags = 64'h7;
  c.s1root = alloc_gtable();
  va = new_va(0);
  void'(map_nested_at(c, va, 0, 0, 64'h7, HL_S2));
  g_tbl_flags = 64'h27;
  tbl1 = gtable_of(c.s1root, va, 1);
  tbl3 = gtable_of(c.s1root, va, 3);
  leaf = {ipa_to_pa(tbl3), idx(va, 3), 3'b000};
  begin
    bit [35:0] ipa2 = new_ipa(0);
    hmap(c.s2root, ipa2, new_pa(0), 0, HL_S2);
    issue(c, va, 2, 0);
    while (!grd(tbl1, idx(va, 1)) [5]) @(posedge clk);
    mwr(leaf, {16'd0, ipa2, 12'd0} | 64'h7);
    drain();
    if (last_rec[RREC_STATUS_LSB+:STATUS_W] != STATUS_OK) fail("moved walk did not translate");
    if ((mrd(leaf) & 64'h60) != 64'h60) fail("A and D not set on the moved leaf");
  end
endtask

// Poisoned reads
task automatic t_poison();
  bit [35:0] va;
  bit [35:0] tbl;
  bit [47:0] a;
  ctx_t c;
  int fills;
  $display("poison: guest descriptor read");
  use_nested();
  va = new_fault_va(0);
  void'(map_nested_at(nctx, va, 0, 0, GL_ALL, HL_S2));
  tbl = gtable_of(nctx.s1root, va, 2);
  a = {ipa_to_pa(tbl), idx(va, 2), 3'b000};
  store.poison[a[47:3]] = AXI_SLVERR;
  fills = fill_count;
  single(nctx, va, 1, 0, -1, 8);
  if (fill_count != fills) fail("a poisoned walk filled a walk cache");
  if (last_ras[RASE_CLASS_LSB+:RAS_CLASS_W] != RAS_POISON || last_ras[RASE_ADDR_LSB+:PA_W] != a)
    fail($sformatf("poison event %h", last_ras));
  store.poison.delete(a[47:3]);

  $display("poison: exclusive read of an update");
  c = nctx;
  c.s1root = alloc_gtable();
  va = new_va(0);
  void'(map_nested_at(c, va, 0, 0, GL_ALL & ~64'h20, HL_S2));
  tbl = gtable_of(c.s1root, va, 3);
  a = {ipa_to_pa(tbl), idx(va, 3), 3'b000};
  store.xpoison[a[47:3]] = AXI_SLVERR;
  single(c, va, 1, 0, -1, 8);
  if (last_ras[RASE_CLASS_LSB+:RAS_CLASS_W] != RAS_POISON || last_ras[RASE_ADDR_LSB+:PA_W] != a)
    fail($sformatf("exclusive poison event %h", last_ras));
  store.xpoison.delete(a[47:3]);
endtask

// Walk timeout on a read and on an update
task automatic t_timeout();
  bit [35:0] va;
  bit [35:0] tbl;
  bit [47:0] a;
  longint t0;
  int cancels;
  $display("timeout: descriptor read never answered in time");
  use_nested();
  csr_walk_timeout = 400;
  va = new_fault_va(0);
  void'(map_nested_at(nctx, va, 0, 0, GL_ALL, HL_S2));
  tbl = gtable_of(nctx.s1root, va, 1);
  a = {ipa_to_pa(tbl), idx(va, 1), 3'b000};
  store.stall[a[47:3]] = 3000;
  cancels = cancel_count;
  t0 = cycle;
  issue(nctx, va, 1, 0, -1, 9);
  drain();
  if (cycle - t0 > 700) fail($sformatf("timeout took %0d cycles", cycle - t0));
  if (cancel_count != cancels + 1) fail("no cancel for the timed-out read");
  if (last_ras[RASE_CLASS_LSB+:RAS_CLASS_W] != RAS_TIMEOUT ||
      last_ras[RASE_ADDR_LSB+:PA_W] != {va, 12'd0})
    fail($sformatf("timeout event %h", last_ras));
  repeat (3200) @(posedge clk);
  store.stall.delete();
  $display("timeout: a later walk of the same context is clean");
  csr_walk_timeout = 20'd65536;
  for (int k = 0; k < 8; k++) issue(nctx, va, 1, 0);
  drain();
  csr_walk_timeout = 400;

  $display("timeout: exclusive read of an update never answered in time");
  va = new_va(0);
  void'(map_nested_at(nctx, va, 0, 0, GL_ALL & ~64'h20, HL_S2));
  tbl = gtable_of(nctx.s1root, va, 3);
  a = {ipa_to_pa(tbl), idx(va, 3), 3'b000};
  u_mem.exclusive_stall[a[47:3]] = 3000;
  cancels = cancel_count;
  issue(nctx, va, 1, 0, -1, 9);
  drain();
  if (cancel_count != cancels + 1) fail("no cancel for the timed-out update");
  repeat (3200) @(posedge clk);
  u_mem.exclusive_stall.delete();
  csr_walk_timeout = 20'd65536;
  issue(nctx, va, 1, 0);
  drain();
endtask

// A walk reading a global leaf while another PCID invalidates its VA
task automatic t_stale_global();
  bit [35:0] va;
  bit [35:0] tbl;
  ctx_t other;
  int saw_stale;
  $display("stale: guest INVLPG from another PCID against a global leaf");
  use_nested();
  other = nctx;
  other.tagid = 12'h1;
  for (int delay = 10; delay < 420; delay += 23) begin
    bit [35:0] ipa2 = new_ipa(0);
    bit [INVD_W-1:0] q[$];
    va = new_va(0);
    void'(map_nested_at(nctx, va, 0, 0, GL_ALL | 64'h100, HL_S2));
    hmap(nctx.s2root, ipa2, new_pa(0), 0, HL_S2);
    tbl = gtable_of(nctx.s1root, va, 3);
    issue(nctx, va, 1, 0);
    saw_stale = 0;
    for (int k = 0; k < delay; k++) begin
      @(posedge clk);
    end
    gwr(tbl, idx(va, 3), {16'd0, ipa2, 12'd0} | GL_ALL | 64'h100);
    q.push_back(inv_desc(INV_GUEST_VA, va, other.tagid, other.vmid));
    broadcast(q);
    drain();
  end
  $display("stale: host by-VA from another ASID against a global leaf");
  for (int delay = 10; delay < 300; delay += 37) begin
    bit [INVD_W-1:0] q[$];
    va = map_host(0, HL_RWXU | 64'h40);
    issue(hctx, va, 1, 0);
    repeat (delay) @(posedge clk);
    hmap(hctx.s1root, va, new_pa(0), 0, HL_RWXU | 64'h40);
    q.push_back(inv_desc(INV_HOST_VA, va, hctx.tagid + 1, 0));
    broadcast(q);
    drain();
  end
  $display("stale: a walk that faults on a page mapped during the walk");
  for (int delay = 10; delay < 420; delay += 29) begin
    bit [35:0] ipa2 = new_ipa(0);
    bit [INVD_W-1:0] q[$];
    va = new_va(0);
    void'(map_nested_at(nctx, va, 0, 0, GL_ALL, HL_S2));
    hmap(nctx.s2root, ipa2, new_pa(0), 0, HL_S2);
    tbl = gtable_of(nctx.s1root, va, 3);
    gwr(tbl, idx(va, 3), 64'd0);
    issue(nctx, va, 1, 0);
    repeat (delay) @(posedge clk);
    gwr(tbl, idx(va, 3), {16'd0, ipa2, 12'd0} | GL_ALL);
    q.push_back(inv_desc(INV_GUEST_VA, va, other.tagid, other.vmid));
    broadcast(q);
    drain();
  end
  $display("stale: broadcasts aligned cycle by cycle with the end of a walk");
  begin
    longint t0;
    int span;
    va = new_va(0);
    void'(map_nested_at(nctx, va, 0, 0, GL_ALL | 64'h100, HL_S2));
    t0 = cycle;
    issue(nctx, va, 1, 0);
    while (outstanding() != 0) @(posedge clk);
    span = int'(cycle - t0);
    for (int delay = span - 16; delay < span + 2; delay++) begin
      bit [35:0] ipa2 = new_ipa(0);
      bit [INVD_W-1:0] q[$];
      va = new_va(0);
      void'(map_nested_at(nctx, va, 0, 0, GL_ALL | 64'h100, HL_S2));
      hmap(nctx.s2root, ipa2, new_pa(0), 0, HL_S2);
      tbl = gtable_of(nctx.s1root, va, 3);
      issue(nctx, va, 1, 0);
      repeat (delay) @(posedge clk);
      gwr(tbl, idx(va, 3), {16'd0, ipa2, 12'd0} | GL_ALL | 64'h100);
      q.push_back(inv_desc(INV_GUEST_VA, va, other.tagid, other.vmid));
      broadcast(q);
      drain();
    end
  end
  if (stale_seen == 0) fail("no walk was ever marked stale");
endtask

// Stage-2 by-IPA of a guest table page held in the S1WC
task automatic t_s2ipa_s1wc();
  $display("s2ipa: unmap each guest table page on a cached path");
  for (int gs = 0; gs < 3; gs++) begin
    for (int l = 0; l <= 3 - gs; l++) begin
      ctx_t c = nctx;
      bit [35:0] va;
      bit [35:0] p;
      bit [35:0] tbl;
      bit [47:0] a;
      int r0;
      bit [INVD_W-1:0] q[$];
      use_nested();
      c.s1root = alloc_gtable();
      va = new_va(gs);
      void'(map_nested_at(c, va, gs, 0, GL_ALL, HL_S2, 1));
      p = mapped_page(c, va, gs);
      if (ref_walk(1, c.s1root, c.s2root, p, 1, 0).status != 0) fail("s2ipa setup");
      single(c, p, 1, 0);
      r0 = u_mem.reads;
      single(c, p, 1, 0);
      if (gs == 0 && u_mem.reads - r0 > 2)
        fail($sformatf("second walk read %0d descriptors", u_mem.reads - r0));
      tbl = gtable_of(c.s1root, va, l);
      a   = hleaf_addr(c.s2root, tbl);
      mwr(a, 64'd0);
      q.push_back(inv_desc(INV_S2_IPA, tbl, 0, c.vmid));
      broadcast(q);
      single(c, p, 1, 0, 1);
    end
  end
endtask

// Random concurrent walks with broadcasts that change nothing
task automatic t_random(int count);
  bit [35:0] vas[$];
  int sizes[$];
  int modes[$];
  $display("random: %0d walks", count);
  u_mem.min_latency = 20;
  u_mem.max_latency = 100;
  u_mem.ready_percent = 80;
  for (int k = 0; k < 48; k++) begin
    int m = $urandom_range(0, 2);
    int s = $urandom_range(0, 2);
    bit [35:0] va;
    if (m == 0) va = map_host(s, rand_host_attr(0));
    else if (m == 1) begin
      bit [63:0] s2a = rand_host_attr(1);
      s2a[2] = $urandom_range(0, 7) != 0;
      va = map_nested(s, $urandom_range(0, 2), rand_guest_flags(), s2a);
    end else va = map_s2off(s, rand_guest_flags());
    vas.push_back(va);
    sizes.push_back(s);
    modes.push_back(m);
  end
  for (int n = 0; n < count; n++) begin
    int k = $urandom_range(0, vas.size() - 1);
    ctx_t c = (modes[k] == 0) ? hctx : ((modes[k] == 1) ? nctx : octx);
    bit [35:0] p = within_page(vas[k], sizes[k]);
    if ($urandom_range(0, 9) == 0) p = p ^ 36'h1000;
    issue(c, p, $urandom_range(0, 2), 1'($urandom));
    if ($urandom_range(0, 99) == 0) begin
      bit [INVD_W-1:0] q[$];
      int nd = $urandom_range(1, 3);
      for (int j = 0; j < nd; j++) begin
        ctx_t t = (j == 0) ? c : nctx;
        q.push_back(inv_desc($urandom_range(0, 7), p, t.tagid, t.vmid));
      end
      broadcast(q);
    end
    if ($urandom_range(0, 3) == 0) @(posedge clk);
  end
  drain();
  u_mem.min_latency = 60;
  u_mem.max_latency = 60;
  u_mem.ready_percent = 100;
endtask

// Nested walk rate with 60-cycle memory and warm walk caches
task automatic t_perf();
  bit [35:0] base = 36'h0_4000_0000 >> 12;
  bit [35:0] ipa_base = 36'h0_1000_0000 >> 12;
  int n = 16384;
  int perm[];
  longint t0;
  int c0;
  real rate;
  $display("perf: building a 64 MiB guest footprint over random 4 KiB host pages");
  use_nested();
  perm = new[n];
  for (int i = 0; i < n; i++) perm[i] = i;
  perm.shuffle();
  for (int i = 0; i < n; i++) begin
    bit [35:0] ipa = ipa_base + 36'(perm[i]);
    gmap(nctx.s1root, base + 36'(i), ipa, 0, GL_ALL);
    hmap(nctx.s2root, ipa, 36'h80_0000 + 36'($urandom_range(0, 1 << 20)), 0, HL_S2);
  end
  check_updates = 0;
  $display("perf: warming the walk caches");
  for (int i = 0; i < 1500; i++) issue(nctx, base + 36'($urandom_range(0, n - 1)), 1, 0);
  drain();
  $display("perf: measuring");
  t0 = cycle;
  c0 = completed;
  for (int i = 0; i < 3000; i++) issue(nctx, base + 36'($urandom_range(0, n - 1)), 1, 0);
  drain();
  rate = 100.0 * (completed - c0) / (cycle - t0);
  $display("PERF walk_nested_per_100_cycles=%0.2f (target 4.00, %0d walks in %0d cycles)", rate,
           completed - c0, cycle - t0);
  if (rate < 4.0) fail("nested walk rate below 4 per 100 cycles");
  check_updates = 1;
endtask

// Reset in mid-traffic
task automatic t_reset();
  bit [35:0] va;
  $display("reset: walks in flight");
  use_nested();
  va = map_nested(0, 0, GL_ALL, HL_S2);
  for (int k = 0; k < 24; k++) issue(nctx, va, 1, 0);
  repeat (150) @(posedge clk);
  rst_n <= 0;
  @(posedge clk);
  for (int s = 0; s < NUM_SLICES; s++) begin
    slice_q[s].delete();
    mshr_q[s].delete();
    for (int m = 0; m < NMSHR; m++) pend_v[s][m] = 0;
  end
  repeat (3) begin
    @(negedge clk);
    if (wreq_ready != 0 || wrsp_valid != 0 || rd_valid || ad_valid || s1_lk_valid ||
        s2_lk_valid || s1_fill_valid || s2wc_fill_valid || ntlb_fill_valid || inv_ack ||
        ras_valid || cancel_valid || stale != 0 || old_fill)
      fail("an output is high in reset");
  end
  rst_n <= 1;
  issue(nctx, va, 1, 0, 0);
  @(posedge clk);
  @(negedge clk);
  if (!wreq_ready[0]) fail("request not taken in the first cycle after reset");
  drain();
  for (int k = 0; k < 16; k++) issue(nctx, va, 2, 0);
  drain();
endtask

// Monitors used by the tests
int fill_count = 0;
int stale_seen = 0;

always @(posedge clk) begin
  if (rst_n) begin
    fill_count += s1_fill_valid + s2wc_fill_valid + ntlb_fill_valid;
    if (stale != 0) stale_seen++;
  end
end

// Second nested context, stage-2 table of its own
ctx_t vctx;
bit   check_ntlb_fills = 0;
int   ntlb_fills_checked = 0;

task automatic build_second_vm();
  vctx.mode = 1;
  vctx.vmid = 16'h0;
  vctx.tagid = 12'h4;
  vctx.s2root = alloc_pa();
  g_s2root = vctx.s2root;
  g_nested = 1;
  vctx.s1root = alloc_gtable();
endtask

// Map one VA of a context to an IPA, backed by its own stage-2 page
function automatic bit [35:0] map_shared_ipa(ctx_t c, bit [35:0] ipa, int gsize, int ssize);
  bit [35:0] va = new_va(gsize);
  g_s2root = c.s2root;
  g_nested = 1;
  gmap(c.s1root, va, ipa, gsize, GL_ALL);
  hmap(c.s2root, ipa, new_pa(ssize), ssize, HL_S2);
  return va;
endfunction

// Two VMIDs whose stage-2 tables map the same IPA to different pages
task automatic t_vmids();
  build_second_vm();
  check_ntlb_fills = 1;
  for (int ss = 0; ss < 3; ss++) begin
    for (int order = 0; order < 2; order++) begin
      ctx_t first = order ? nctx : vctx;
      ctx_t second = order ? vctx : nctx;
      bit [35:0] ipa = new_ipa(ss);
      bit [35:0] va_first = map_shared_ipa(first, ipa, 0, ss);
      bit [35:0] va_second = map_shared_ipa(second, ipa, 0, ss);
      ref_t r1 = ref_walk(1, first.s1root, first.s2root, va_first, 1, 0);
      ref_t r2 = ref_walk(1, second.s1root, second.s2root, va_second, 1, 0);
      $display("vmids: stage-2 size %0d, VMID %0d then VMID %0d", ss, first.vmid, second.vmid);
      if (r1.status != 0 || r2.status != 0 || r1.ppn == r2.ppn) fail("vmids setup");

      // Warm the walk caches in one VMID, then walk the same IPA in the other
      single(first, va_first, 1, 0);
      single(first, va_first, 1, 0);
      single(second, va_second, 1, 0);
      single(second, va_second, 1, 0);
      single(first, va_first, 1, 0);
    end
  end

  // Interleave both VMIDs on the same IPAs
  $display("vmids: concurrent walks of both VMIDs");
  begin
    bit [35:0] va_a[$];
    bit [35:0] va_b[$];
    for (int k = 0; k < 8; k++) begin
      bit [35:0] ipa = new_ipa(0);
      va_a.push_back(map_shared_ipa(nctx, ipa, 0, 0));
      va_b.push_back(map_shared_ipa(vctx, ipa, 0, 0));
    end
    for (int n = 0; n < 200; n++) begin
      int k = $urandom_range(0, 7);
      if ($urandom_range(0, 1)) issue(nctx, va_a[k], 1, 0);
      else issue(vctx, va_b[k], 1, 0);
    end
    drain();
  end
  check_ntlb_fills = 0;
  $display("vmids: %0d NTLB fills checked", ntlb_fills_checked);
  if (ntlb_fills_checked == 0) fail("no NTLB fill was checked");
endtask

// Every NTLB fill against the stage-2 tables, with S1WC hits on the path
task automatic t_ntlb_fills();
  build_second_vm();
  check_ntlb_fills = 1;
  for (int gs = 0; gs < 3; gs++) begin
    for (int ss = 0; ss < 3; ss++) begin
      for (int v = 0; v < 2; v++) begin
        ctx_t c = v ? vctx : nctx;
        bit [35:0] va = map_nested_at(c, new_va(gs), gs, ss, GL_ALL, HL_S2);
        $display("ntlb_fills: VMID %0d guest size %0d stage-2 size %0d", c.vmid, gs, ss);

        // Repeat walks in one region so that later ones start from the S1WC
        for (int j = 0; j < 6; j++) single(c, mapped_page(c, va, gs), $urandom_range(0, 2), 0);
      end
    end
  end
  check_ntlb_fills = 0;
  $display("ntlb_fills: %0d NTLB fills checked", ntlb_fills_checked);
  if (ntlb_fills_checked == 0) fail("no NTLB fill was checked");
endtask

// Check an NTLB fill against the stage-2 table of its VMID
always @(posedge clk) begin
  if (rst_n && check_ntlb_fills && ntlb_fill_valid) begin
    bit [15:0] vmid;
    bit [35:0] ipa;
    bit [35:0] ppn;
    int size;
    bit [2:0] perm;
    bit [2:0] mt;
    hres_t h;
    bit [35:0] want_ppn;
    bit [2:0] want_perm;
    vmid = ntlb_fill[NTF_VMID_LSB+:VMID_W];
    ipa = ntlb_fill[NTF_IPA_LSB+:PN_W];
    ppn = ntlb_fill[NTF_PPN_LSB+:PN_W];
    size = int'(ntlb_fill[NTF_SIZE_LSB+:SIZE_W]);
    perm = ntlb_fill[NTF_PERM_LSB+:3];
    mt = ntlb_fill[NTF_MT_LSB+:MT_W];
    h = hwalk((vmid == vctx.vmid) ? vctx.s2root : nctx.s2root, ipa, 1);
    want_ppn = h.pa4k & ~size_mask(h.size);
    want_perm = {h.x, h.w, h.r};
    ntlb_fills_checked++;
    if (vmid != vctx.vmid && vmid != nctx.vmid)
      fail($sformatf("NTLB fill for unknown VMID %0d", vmid));
    else if (h.fault)
      fail($sformatf("NTLB fill VMID %0d IPA %h: stage 2 does not map it", vmid, ipa));
    else if (h.size != size || (ipa & size_mask(
            size
        )) != 0 || ppn != want_ppn || perm != want_perm || mt != h.mt)
      fail($sformatf(
           "NTLB fill VMID %0d IPA %h: ppn %h size %0d perm %b mt %0d, tables give %h %0d %b %0d",
           vmid,
           ipa,
           ppn,
           size,
           perm,
           mt,
           want_ppn,
           h.size,
           want_perm,
           h.mt
           ));
  end
end

// Port monitors for the timeout tests
int rd_rsp_seen = 0;
int xwr_rsp_seen = 0;
int r_beats = 0;
int b_beats = 0;
int rd_withdrawn = 0;
int ad_withdrawn = 0;

always @(posedge clk) begin
  if (rst_n) begin
    rd_rsp_seen += rd_rsp_valid;
    xwr_rsp_seen += xwr_rsp_valid;
    r_beats += rvalid && rready;
    b_beats += bvalid && bready;
    if (cancel_valid && rd_valid && !rd_ready && rd_ctx == cancel_ctx) rd_withdrawn++;
    if (cancel_valid && ad_valid && !ad_ready && ad_ctx == cancel_ctx) ad_withdrawn++;
  end
end

// Walk timeout while the AXI port accepts no read or write address
task automatic t_port_timeout();
  localparam int Limit = 300;
  // Let the update walks finish their reads first. A nested walk makes up to 24 reads of
  // about 70 cycles each at 60-cycle memory, and it must reach its first pair before the limit.
  localparam int UpdateLimit = 2000;
  localparam int Walks = 12;
  bit [35:0] vas[$];
  longint t0;
  int cancels;
  int events;
  int busy_ids;
  int beats0;
  int rsps0;
  int writes0;

  $display("port_timeout: ARREADY held low, %0d walks, limit %0d", Walks, Limit);
  use_nested();
  for (int k = 0; k < Walks; k++) vas.push_back(map_nested(0, 0, GL_ALL, HL_S2));
  csr_walk_timeout = Limit;
  u_mem.ar_hold = 1;
  cancels = cancel_count;
  events = ras_count;
  rd_withdrawn = 0;
  t0 = cycle;
  foreach (vas[k]) issue(nctx, vas[k], 1, 0, k % NUM_SLICES, 9);
  drain();
  $display("port_timeout: every walk ended after %0d cycles, %0d cancels, %0d reads withdrawn",
           cycle - t0, cancel_count - cancels, rd_withdrawn);
  if (cycle - t0 > ((Walks + NUM_WALKERS - 1) / NUM_WALKERS) * (Limit + TimeoutEnd) + 100)
    fail($sformatf("walks took %0d cycles", cycle - t0));
  if (ras_count - events != Walks)
    fail($sformatf("%0d error events for %0d timed-out walks", ras_count - events, Walks));
  if (last_ras[RASE_CLASS_LSB+:RAS_CLASS_W] != RAS_TIMEOUT) fail("last event is not a timeout");
  if (cancel_count == cancels) fail("no cancel for a walk waiting on a read");
  if (rd_withdrawn == 0) fail("no held read was withdrawn");
  if (!arvalid) fail("no read address left on the bus");

  // Release the channel well after the last expiry and drop the late beats
  repeat (Limit) @(posedge clk);
  busy_ids = $countones(u_axi.axi_id_busy);
  beats0 = r_beats;
  rsps0 = rd_rsp_seen;
  $display("port_timeout: ARREADY released with %0d IDs reserved", busy_ids);
  if (busy_ids == 0) fail("no ID reserved by an orphaned read");
  u_mem.ar_hold = 0;
  repeat (u_mem.max_latency + 40) @(posedge clk);
  if (r_beats - beats0 != busy_ids)
    fail($sformatf("%0d late beats for %0d reserved IDs", r_beats - beats0, busy_ids));
  if (rd_rsp_seen != rsps0) fail("a late read beat reached the walker");
  if (u_axi.axi_id_busy != 0) fail("IDs still reserved after the late beats");

  $display("port_timeout: later walks of the same contexts");
  csr_walk_timeout = 20'd65536;
  foreach (vas[k]) issue(nctx, vas[k], 1, 0, k % NUM_SLICES);
  drain();
  for (int k = 0; k < 2 * NUM_WALKERS; k++) issue(nctx, vas[0], 2, 0);
  drain();

  $display("port_timeout: AWREADY held low, walks that set A, limit %0d", UpdateLimit);
  vas.delete();
  for (int k = 0; k < NUM_WALKERS; k++) vas.push_back(map_nested(0, 0, GL_ALL & ~64'h20, HL_S2));
  csr_walk_timeout = UpdateLimit;
  u_mem.aw_hold = 1;
  cancels = cancel_count;
  events = ras_count;
  writes0 = u_mem.exclusive_writes;
  t0 = cycle;
  foreach (vas[k]) issue(nctx, vas[k], 1, 0, k % NUM_SLICES, 9);
  drain();
  $display("port_timeout: every walk ended after %0d cycles, %0d cancels", cycle - t0,
           cancel_count - cancels);
  if (cycle - t0 > UpdateLimit + TimeoutEnd + 100)
    fail($sformatf("walks took %0d cycles", cycle - t0));
  if (cancel_count - cancels != NUM_WALKERS) fail("not every waiting update was cancelled");
  if (ras_count - events != NUM_WALKERS) fail("not one error event per timed-out walk");
  if (u_mem.exclusive_writes != writes0) fail("an exclusive write completed while AWREADY was low");
  if (!awvalid) fail("no write address left on the bus");

  repeat (Limit) @(posedge clk);
  busy_ids = $countones(u_axi.axi_id_busy);
  beats0 = b_beats;
  rsps0 = xwr_rsp_seen;
  $display("port_timeout: AWREADY released with %0d IDs reserved", busy_ids);
  if (busy_ids != 1) fail($sformatf("%0d IDs reserved, expected the one written", busy_ids));
  u_mem.aw_hold = 0;
  repeat (u_mem.max_latency + 40) @(posedge clk);
  if (b_beats - beats0 != 1) fail($sformatf("%0d late write responses", b_beats - beats0));
  if (xwr_rsp_seen != rsps0) fail("a late write response reached the update engine");
  if (u_axi.axi_id_busy != 0) fail("IDs still reserved after the late response");

  $display("port_timeout: later walks of the same contexts set their bits");
  csr_walk_timeout = 20'd65536;
  writes0 = u_mem.exclusive_writes;
  foreach (vas[k]) issue(nctx, vas[k], 1, 0, k % NUM_SLICES);
  drain();
  if (u_mem.exclusive_writes - writes0 != NUM_WALKERS - 1)
    fail($sformatf(
         "%0d exclusive writes after the release, expected %0d",
         u_mem.exclusive_writes - writes0,
         NUM_WALKERS - 1
         ));
endtask

// Update engine answers seen
int aborted_count = 0;
int ad_rsp_count = 0;

always @(posedge clk) begin
  if (rst_n && ad_rsp_valid) begin
    ad_rsp_count++;
    if (ad_rsp_status == AD_ST_ABORTED) aborted_count++;
  end
end

// Updates with both hand-overs stalled, then an update held past the timeout
task automatic t_update_stall();
  localparam int Walks = 160;
  localparam int Limit = 600;
  localparam int Blocked = NUM_WALKERS + 4;
  bit [35:0] vas[$];
  int modes[$];
  int sizes[$];
  bit walked[24];
  int ok0;
  int done0;
  int cancels;
  int events;
  int writes0;
  ctx_t c;

  $display("update_stall: %0d walks that set A, D and AF, read and update hand-overs stalled",
           Walks);
  u_mem.min_latency = 10;
  u_mem.max_latency = 40;
  rd_stall_pct = 40;
  ad_stall_pct = 60;
  g_tbl_flags = 64'h7;
  g_tbl_s2attr = 64'h01c;
  c = nctx;
  use_nested();
  c.s1root = alloc_gtable();
  walked   = '{default: 0};
  for (int k = 0; k < 24; k++) begin
    int m = k % 3;
    int size = $urandom_range(0, 2);
    bit [35:0] va;
    if (m == 0) va = map_host(size, HL_RWXU & ~64'h400);
    else if (m == 1) va = map_nested_at(c, new_va(size), size, size, 64'h7, HL_S2 & ~64'h400);
    else va = map_s2off(size, 64'h7);
    vas.push_back(va);
    modes.push_back(m);
    sizes.push_back(size);
  end
  g_tbl_flags = 64'h27;
  g_tbl_s2attr = 64'h41c;
  ok0 = ok_count;
  done0 = completed;
  for (int n = 0; n < Walks; n++) begin
    int   k = $urandom_range(0, vas.size() - 1);
    ctx_t t = (modes[k] == 0) ? hctx : ((modes[k] == 1) ? c : octx);
    walked[k] = 1;
    issue(t, within_page(vas[k], sizes[k]), $urandom_range(0, 2), 0);
    if ($urandom_range(0, 1) == 0) @(posedge clk);
  end
  drain();
  if (completed - done0 != Walks || ok_count - ok0 != Walks)
    fail($sformatf("%0d of %0d walks translated", ok_count - ok0, Walks));
  foreach (vas[k]) begin
    ctx_t t = (modes[k] == 0) ? hctx : ((modes[k] == 1) ? c : octx);
    if (walked[k] && ref_walk(modes[k], t.s1root, t.s2root, vas[k], 1, 0).nupd != 0)
      fail($sformatf("bits of vpn %h left clear", vas[k]));
  end
  rd_stall_pct = 0;
  ad_stall_pct = 0;
  u_mem.min_latency = 60;
  u_mem.max_latency = 60;

  $display("update_stall: update hand-over blocked, %0d host walks, limit %0d", Blocked, Limit);
  vas.delete();
  for (int k = 0; k < Blocked; k++) vas.push_back(map_host(0, HL_RWXU & ~64'h400));
  csr_walk_timeout = Limit;
  ad_block = 1;
  cancels = cancel_count;
  events = ras_count;
  writes0 = u_mem.exclusive_writes;
  ad_withdrawn = 0;
  foreach (vas[k]) issue(hctx, vas[k], 1, 0, k % NUM_SLICES, CAUSE_TIMEOUT);
  drain();
  $display("update_stall: %0d cancels, %0d held updates withdrawn", cancel_count - cancels,
           ad_withdrawn);
  if (ras_count - events != Blocked)
    fail($sformatf("%0d error events for %0d timed-out walks", ras_count - events, Blocked));
  if (last_ras[RASE_CLASS_LSB+:RAS_CLASS_W] != RAS_TIMEOUT) fail("last event is not a timeout");
  if (ad_withdrawn == 0) fail("no held update was withdrawn");
  if (cancel_count - cancels != ad_withdrawn)
    fail("a cancel was raised for a walk with nothing at the update engine or memory port");
  if (u_mem.exclusive_writes != writes0) fail("an exclusive write was made while the hand-over was blocked");
  foreach (vas[k])
    if (ref_walk(0, hctx.s1root, 0, vas[k], 1, 0).nupd != 1)
      fail($sformatf("access flag of vpn %h changed by a walk that timed out", vas[k]));

  $display("update_stall: later walks of the same pages set their access flags");
  ad_block = 0;
  csr_walk_timeout = 20'd65536;
  foreach (vas[k]) issue(hctx, vas[k], 1, 0, k % NUM_SLICES);
  drain();
  foreach (vas[k])
    if (ref_walk(0, hctx.s1root, 0, vas[k], 1, 0).nupd != 0)
      fail($sformatf("access flag of vpn %h left clear", vas[k]));
endtask

// An invalidation that stales a walk during its update pair
task automatic t_abort();
  localparam int Limit = 800;
  localparam int Rounds = 6;
  bit [35:0] va;
  longint t0;
  int aborted0;
  int ok0;

  $display("abort: host by-VA from another ASID during the access-flag pair, limit %0d", Limit);
  csr_walk_timeout = Limit;
  for (int n = 0; n < Rounds; n++) begin
    bit [INVD_W-1:0] q[$];
    va = map_host(0, HL_RWXU & ~64'h400);
    aborted0 = aborted_count;
    ok0 = ok_count;

    // Hold the update until late in the walk's count, then stale the walk
    ad_block = 1;
    t0 = cycle;
    issue(hctx, va, 1, 0);
    while (cycle - t0 < Limit - 150 + 10 * n) @(posedge clk);
    if (!ad_valid) fail("the walk has not reached its update");
    ad_block = 0;
    while (!(ad_valid && ad_ready)) @(posedge clk);
    repeat (n % 3) @(posedge clk);
    q.push_back(inv_desc(INV_HOST_VA, va, hctx.tagid + 1, 0));
    broadcast(q);
    drain();

    // The restart also restarts the count, so the walk outlives the limit
    if (aborted_count != aborted0 + 1)
      fail($sformatf("%0d aborted updates, expected one", aborted_count - aborted0));
    if (ok_count != ok0 + 1) fail("the restarted walk did not translate");
    if (cycle - t0 <= Limit) fail($sformatf("walk ended %0d cycles after its start", cycle - t0));
    if (ref_walk(0, hctx.s1root, 0, va, 1, 0).nupd != 0) fail("access flag left clear");
  end
  csr_walk_timeout = 20'd65536;
endtask

// Broadcasts aimed at the ends of concurrent walks
// A read of a final leaf marks the end of a walk. Each page has its own 1 GiB
// region, so a region descriptor from another tag ID stales only the walks of
// that page and clears no walk-cache entry.
bit [INVD_W-1:0] end_desc[bit [47:0]];
bit [47:0] last_rd_addr[NUM_WALKERS];
bit aim_en = 0;
longint aim_due = -1;
bit [INVD_W-1:0] aim_desc;

always @(posedge clk) begin
  if (rst_n && rd_valid && rd_ready) last_rd_addr[rd_ctx] = rd_addr;
  if (rst_n && aim_en && rd_rsp_valid && aim_due < 0) begin
    automatic bit [47:0] a = last_rd_addr[rd_rsp_ctx];
    if (end_desc.exists(a) && $urandom_range(0, 2) != 0) begin
      aim_due  = cycle + $urandom_range(0, 7);
      aim_desc = end_desc[a];
    end
  end
end

task automatic t_stale_ends();
  localparam int Walks = 1200;
  localparam int Nested = 96;
  localparam int Host = 32;
  bit [35:0] pages[$];
  bit is_host[$];
  bit stop = 0;
  int ok0;
  int batches = 0;
  int stale0 = stale_seen;

  $display("stale_ends: %0d walks over %0d nested and %0d host pages", Walks, Nested, Host);
  u_mem.min_latency = 2;
  u_mem.max_latency = 12;
  use_nested();
  for (int k = 0; k < Nested + Host; k++) begin
    bit [35:0] va;
    bit [35:0] ipa;
    if (k < Nested) begin
      va = map_nested(0, $urandom_range(0, 2), GL_ALL, HL_S2);
      ipa = grd(gtable_of(nctx.s1root, va, 3), idx(va, 3)) >> 12;
      end_desc[hleaf_addr(nctx.s2root, ipa)] =
          inv_desc(INV_GUEST_VA, va, nctx.tagid + 1, nctx.vmid);
    end else begin
      va = map_host(0, HL_RWXU);
      end_desc[hleaf_addr(hctx.s1root, va)] = inv_desc(INV_HOST_VA, va, hctx.tagid + 1, 0);
    end
    pages.push_back(va);
    is_host.push_back(k >= Nested);
  end

  check_ntlb_fills = 1;
  ok0 = ok_count;
  aim_en = 1;
  fork
    begin
      for (int n = 0; n < Walks; n++) begin
        int k = $urandom_range(0, pages.size() - 1);
        issue(is_host[k] ? hctx : nctx, pages[k], $urandom_range(0, 2), 0);
      end
      drain();
      stop = 1;
    end
    begin
      while (!stop) begin
        @(posedge clk);
        if (aim_due >= 0 && cycle >= aim_due) begin
          bit [INVD_W-1:0] q[$];

          // Start a batch only while no old fill is held, as the shootdown unit does
          if (!old_fill) begin
            q.push_back(aim_desc);
            broadcast(q);
            batches++;
          end
          aim_due = -1;
        end
      end
    end
  join
  aim_en = 0;
  check_ntlb_fills = 0;
  u_mem.min_latency = 60;
  u_mem.max_latency = 60;
  $display("stale_ends: %0d batches, %0d cycles with a stale walk, %0d results after a descriptor",
           batches, stale_seen - stale0, held_checks);
  if (ok_count - ok0 != Walks)
    fail($sformatf("%0d of %0d walks translated", ok_count - ok0, Walks));
  if (batches < Walks / 4) fail($sformatf("only %0d batches were aimed", batches));
  if (stale_seen == stale0) fail("no walk was marked stale");
  if (held_checks == 0) fail("no result followed a descriptor");
endtask

// Walk timeout disabled against a read that takes longer than the count
task automatic t_timeout_off();
  localparam int Hold = 20000;
  bit [35:0] va;
  bit [35:0] tbl;
  bit [47:0] a;
  longint t0;
  int ok0;
  int events;

  $display("timeout_off: a descriptor read held for %0d cycles with the timeout disabled", Hold);
  use_nested();
  va = new_fault_va(0);
  void'(map_nested_at(nctx, va, 0, 0, GL_ALL, HL_S2));
  tbl = gtable_of(nctx.s1root, va, 2);
  a = {ipa_to_pa(tbl), idx(va, 2), 3'b000};
  store.stall[a[47:3]] = Hold;
  csr_walk_timeout = 0;
  ok0 = ok_count;
  events = ras_count;
  t0 = cycle;
  issue(nctx, va, 1, 0);
  drain(Hold + 100000);
  $display("timeout_off: the walk ended after %0d cycles", cycle - t0);
  if (ok_count != ok0 + 1) fail("the walk did not translate");
  if (ras_count != events) fail("an error event was raised");
  if (cycle - t0 < Hold) fail("the held read was not held");
  store.stall.delete();

  csr_walk_timeout = 20'd65536;
endtask

// Guest table attributes that carry down the walk, and guest tables in stage-2 blocks
task automatic t_table_attrs();
  bit [35:0] va;
  ctx_t c;

  $display("table_attrs: U clear and NX set in every guest table descriptor");
  for (int m = 1; m <= 2; m++) begin
    c = (m == 1) ? nctx : octx;
    if (m == 1) use_nested();
    else use_s2off();
    g_tbl_flags = 64'h23;
    c.s1root = alloc_gtable();
    va = new_fault_va(0);
    if (m == 1) void'(map_nested_at(c, va, 0, 0, GL_ALL, HL_S2));
    else gmap(c.s1root, va, new_pa(0), 0, GL_ALL);
    single(c, va, 1, 1, 6);
    single(c, va, 0, 0);
    g_tbl_flags = 64'h27 | (64'h1 << 63);
    c.s1root = alloc_gtable();
    va = new_fault_va(1);
    if (m == 1) void'(map_nested_at(c, va, 1, 1, GL_ALL, HL_S2));
    else gmap(c.s1root, va, new_pa(1), 1, GL_ALL);
    single(c, within_page(va, 1), 0, 0, 5);
    single(c, within_page(va, 1), 2, 1);
    g_tbl_flags = 64'h27;
  end

  $display("table_attrs: every guest table page inside one stage-2 block");
  use_nested();
  for (int ss = 1; ss <= 2; ss++) begin
    bit [35:0] block = new_ipa(ss) & ~size_mask(ss);
    bit [35:0] ipa = new_ipa(0);
    hmap(nctx.s2root, block, new_pa(ss), ss, HL_S2);
    hmap(nctx.s2root, ipa, new_pa(0), 0, HL_S2);
    c = nctx;
    c.s1root = block;
    va = new_fault_va(0);
    for (int l = 0; l < 3; l++)
    gwr(block + 36'(l), idx(va, l), {16'd0, block + 36'(l + 1), 12'd0} | g_tbl_flags);
    gwr(block + 36'd3, idx(va, 3), {16'd0, ipa, 12'd0} | GL_ALL);
    for (int k = 0; k < 3; k++) single(c, va, k, 0);
    if (ref_walk(1, c.s1root, c.s2root, va, 1, 0).status != 0) fail("stage-2 block setup");

    // Walk a neighbour that starts from the S1WC entry of the blocked path
    begin
      bit [35:0] va2 = va ^ 36'h1;
      bit [35:0] ipa2 = new_ipa(0);
      hmap(nctx.s2root, ipa2, new_pa(0), 0, HL_S2);
      gwr(block + 36'd3, idx(va2, 3), {16'd0, ipa2, 12'd0} | GL_ALL);
      single(c, va2, 1, 0);
    end
  end
endtask

// A walk made stale while its read is held past the timeout
task automatic t_stale_timeout();
  localparam int Limit = 400;
  localparam int Rounds = 4;
  bit [35:0] va;
  int stale0;
  int cancels;

  $display("stale_timeout: a held leaf read, limit %0d, and a broadcast that stales the walk", Limit);
  csr_walk_timeout = Limit;
  for (int n = 0; n < Rounds; n++) begin
    bit [INVD_W-1:0] q[$];
    va = map_host(0, HL_RWXU);
    begin
      bit [47:0] leaf = hleaf_addr(hctx.s1root, va);
      store.stall[leaf[47:3]] = 3000;
    end
    stale0 = stale_seen;
    cancels = cancel_count;
    issue(hctx, va, 1, 0, -1, CAUSE_TIMEOUT);

    // Stale the walk while it waits for the held leaf, which three 60-cycle reads precede
    repeat (300 + 20 * n) @(posedge clk);
    q.push_back(inv_desc(INV_HOST_VA, va, hctx.tagid + 1, 0));
    if (!pst_inv_stales_walk(q[0], hctx.mode[MODE_W-1:0], hctx.vmid, hctx.tagid, va))
      fail("the broadcast does not stale the walk");
    broadcast(q);

    // The walk must still end with TIMEOUT within the bound of its start
    drain(5000);
    if (stale_seen == stale0) fail("the walk was not marked stale");
    if (cancel_count != cancels + 1) fail("no cancel for the timed-out read");
    repeat (3200) @(posedge clk);
    store.stall.delete();
  end
  csr_walk_timeout = 20'd65536;
endtask

// Three-descriptor batches while results leave
// No descriptor stales a host walk, so results keep flowing through every beat
// of a batch, and each must carry the epoch of the last completed batch.
task automatic t_batch_epoch();
  localparam int Walks = 2000;
  bit [35:0] pages[$];
  bit stop = 0;
  int batches = 0;

  $display("batch_epoch: %0d host walks under three-descriptor batches", Walks);
  u_mem.min_latency = 2;
  u_mem.max_latency = 12;
  for (int k = 0; k < 32; k++) pages.push_back(map_host(0, HL_RWXU));
  fork
    begin
      for (int n = 0; n < Walks; n++) issue(hctx, pages[$urandom_range(0, 31)], $urandom_range(0, 2), 0);
      drain();
      stop = 1;
    end
    begin
      while (!stop) begin
        bit [INVD_W-1:0] q[$];
        repeat ($urandom_range(2, 6)) @(posedge clk);

        // Start a batch only while no old fill is held, as the shootdown unit does
        if (!old_fill) begin
          for (int j = 0; j < 3; j++) q.push_back(inv_desc(INV_GUEST_PCID, 0, 12'(j), 16'h3abc));
          broadcast(q);
          batches++;
        end
      end
    end
  join
  u_mem.min_latency = 60;
  u_mem.max_latency = 60;
  $display("batch_epoch: %0d batches", batches);
  if (batches < Walks / 20) fail($sformatf("only %0d batches", batches));
endtask

// Count the walk-cache hits at the lookup ports while offer_count is set
bit offer_count = 0;
int offered_s1wc = 0;
int offered_ntlb = 0;
int offered_s2wc = 0;
bit [PWC_LAT-1:0] offer_s1_pipe = '0;
bit [PWC_LAT-1:0] offer_s2_pipe = '0;

always @(posedge clk) begin
  if (!rst_n) begin
    offer_s1_pipe <= '0;
    offer_s2_pipe <= '0;
  end else begin
    offer_s1_pipe <= {offer_s1_pipe[PWC_LAT-2:0], s1_lk_valid};
    offer_s2_pipe <= {offer_s2_pipe[PWC_LAT-2:0], s2_lk_valid};
    if (offer_count && offer_s1_pipe[PWC_LAT-1] && s1_rsp[S1R_HIT_LSB]) offered_s1wc++;
    if (offer_count && offer_s2_pipe[PWC_LAT-1] && s2_rsp[S2R_NHIT_LSB]) offered_ntlb++;
    if (offer_count && offer_s2_pipe[PWC_LAT-1] && !s2_rsp[S2R_NHIT_LSB] && s2_rsp[S2R_WHIT_LSB])
      offered_s2wc++;
  end
end

// Build two contexts of one VMID and one guest root value, whose stage-2
// roots place the guest root table on different pages
task automatic build_root_pair(bit [15:0] vmid, output ctx_t old_c, output ctx_t new_c);
  old_c = nctx;
  new_c = nctx;
  old_c.vmid = vmid;
  new_c.vmid = vmid;
  old_c.s2root = alloc_pa();
  new_c.s2root = alloc_pa();
  g_s2root = new_c.s2root;
  g_nested = 1;
  new_c.s1root = alloc_gtable();
  old_c.s1root = new_c.s1root;
  hmap(old_c.s2root, old_c.s1root, alloc_pa(), 0, g_tbl_s2attr);
endtask

// Wait for a number of results beyond a count, then until no fill has come for 64 cycles
task automatic wait_results(int base, int count);
  longint start = cycle;
  int quiet = 0;
  while (completed < base + count && cycle - start < 40000) @(posedge clk);
  if (completed < base + count) fail($sformatf("only %0d of %0d results", completed - base, count));
  while (quiet < 64) begin
    @(posedge clk);
    if (s1_fill_valid || s2wc_fill_valid || ntlb_fill_valid) quiet = 0;
    else quiet++;
  end
endtask

// Check that a walk through one root and through the other give different outcomes
function automatic void check_roots_differ(string what, ctx_t old_c, ctx_t new_c, bit [35:0] va);
  ref_t r_old = ref_walk(1, old_c.s1root, old_c.s2root, va, 1, 0);
  ref_t r_new = ref_walk(1, new_c.s1root, new_c.s2root, va, 1, 0);
  if (r_old.status != STATUS_OK)
    fail($sformatf("mark_nocache setup: %s, the old root does not translate %h", what, va));
  if (r_new.status == STATUS_OK && r_new.ppn == r_old.ppn)
    fail($sformatf("mark_nocache setup: %s, both roots map %h to %h", what, va, r_old.ppn));
endfunction

// Walk a retired stage-2 root with marked walks while the walk caches hold
// entries of the same VMID and guest root made through its successor. Each
// result must come from the tables of its own root.
task automatic t_mark_nocache();
  ctx_t old_c, new_c;
  bit [35:0] va, va_far;
  bit [15:0] vmid = 16'h0600;
  int base;
  int s1wc_total = 0;
  int ntlb_total = 0;
  int s2wc_total = 0;

  // Mark the walks by their requests, with stage-2 leaves of each size
  for (int ss = 0; ss < 3; ss++) begin
    build_root_pair(vmid++, old_c, new_c);
    va = new_va(0);
    void'(map_nested_at(new_c, va, 0, ss, GL_ALL, HL_S2));
    void'(map_nested_at(old_c, va, 0, ss, GL_ALL, HL_S2));
    va_far = map_nested_at(old_c, new_va(0), 0, 0, GL_ALL, HL_S2);
    check_roots_differ("request mark", old_c, new_c, va);
    check_roots_differ("request mark, far page", old_c, new_c, va_far);
    $display(
        "mark_nocache: VMID %h, stage-2 size %0d, marked requests beside entries of the new root",
        old_c.vmid, ss);

    // Fill the walk caches through the new root
    single(new_c, va, 1, 0);
    single(new_c, va, 1, 0);

    // Walk the old root with marked requests
    offered_s1wc = 0;
    offered_ntlb = 0;
    offered_s2wc = 0;
    offer_count  = 1;
    issue(old_c, va, 1, 0, -1, 0, 1);
    drain();
    issue(old_c, va_far, 1, 0, -1, 0, 1);
    drain();
    offer_count = 0;
    $display(
        "mark_nocache: walk-cache hits offered to the marked walks: S1WC %0d, NTLB %0d, S2WC %0d",
        offered_s1wc, offered_ntlb, offered_s2wc);
    s1wc_total += offered_s1wc;
    ntlb_total += offered_ntlb;
    s2wc_total += offered_s2wc;

    // Walk the new root again, whose entries must still serve it
    single(new_c, va, 1, 0);
  end

  // Mark the walk by INV_S2_VMID while it runs, then restart it once the
  // walk caches hold entries of the new root
  for (int ss = 0; ss < 3; ss++) begin
    bit [INVD_W-1:0] q[$];
    longint start;
    build_root_pair(vmid++, old_c, new_c);
    va = new_va(0);
    void'(map_nested_at(new_c, va, 0, ss, GL_ALL, HL_S2));
    void'(map_nested_at(old_c, va, 0, ss, GL_ALL & ~64'h20, HL_S2));
    check_roots_differ("descriptor mark", old_c, new_c, va);
    $display("mark_nocache: VMID %h, stage-2 size %0d, INV_S2_VMID during the walk of the old root",
             old_c.vmid, ss);

    // Start the old-root walk and mark it, and hold its guest A update
    ad_block = 1;
    issue(old_c, va, 1, 0);
    repeat (20) @(posedge clk);
    while (old_fill) @(posedge clk);
    q.push_back(inv_desc(INV_S2_VMID, 0, 0, old_c.vmid));
    broadcast(q);
    start = cycle;
    while (!ad_valid && cycle - start < 20000) @(posedge clk);
    if (!ad_valid) fail("mark_nocache: the old-root walk never asked for its update");

    // Fill the walk caches through the new root while the update waits
    base = completed;
    issue(new_c, va, 1, 0);
    wait_results(base, 1);
    base = completed;
    issue(new_c, va, 1, 0);
    wait_results(base, 1);
    if (!ad_valid || outstanding() != 1)
      fail("mark_nocache: the old-root walk did not wait for its update");

    // Stale the walk without clearing any entry of the new root, then let it restart
    offered_s1wc = 0;
    offered_ntlb = 0;
    offered_s2wc = 0;
    offer_count  = 1;
    q.delete();
    while (old_fill) @(posedge clk);
    q.push_back(inv_desc(INV_GUEST_VA, va, old_c.tagid ^ 12'h1, old_c.vmid));
    broadcast(q);
    ad_block = 0;
    drain();
    offer_count = 0;
    $display(
        "mark_nocache: walk-cache hits offered to the restarted walk: S1WC %0d, NTLB %0d, S2WC %0d",
        offered_s1wc, offered_ntlb, offered_s2wc);
    s1wc_total += offered_s1wc;
    ntlb_total += offered_ntlb;
    s2wc_total += offered_s2wc;
    single(new_c, va, 1, 0);
  end

  // Require every walk cache to have offered a hit to a marked walk
  $display("mark_nocache: hits offered to marked walks in all: S1WC %0d, NTLB %0d, S2WC %0d",
           s1wc_total, ntlb_total, s2wc_total);
  if (s1wc_total == 0 || ntlb_total == 0 || s2wc_total == 0)
    fail("mark_nocache: some walk cache never offered a hit to a marked walk");
endtask

task automatic run_test(string name);
  case (name)
    "modes": t_modes();
    "faults": t_faults();
    "updates": t_updates();
    "edit": t_edit();
    "poison": t_poison();
    "timeout": t_timeout();
    "port_timeout": t_port_timeout();
    "stale_global": t_stale_global();
    "s2ipa_s1wc": t_s2ipa_s1wc();
    "random": t_random(3000);
    "perf": t_perf();
    "reset": t_reset();
    "vmids": t_vmids();
    "ntlb_fills": t_ntlb_fills();
    "update_stall": t_update_stall();
    "abort": t_abort();
    "stale_ends": t_stale_ends();
    "timeout_off": t_timeout_off();
    "table_attrs": t_table_attrs();
    "stale_timeout": t_stale_timeout();
    "batch_epoch": t_batch_epoch();
    "mark_accept": t_mark_accept();
    "mark_nocache": t_mark_nocache();
    "cancel_phases": t_cancel_phases();
    "cancel_cross": t_cancel_cross();
    "cancel_timeout": t_cancel_timeout();
    "cancel_all": t_cancel_all();
    "cancel_orphan": t_cancel_orphan();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
