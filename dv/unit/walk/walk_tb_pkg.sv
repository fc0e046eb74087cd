// Walker testbench memory, table builder and reference walk

package walk_tb_pkg;

  // Table memory, shared with the AXI memory model
  pst_tb_pkg::pst_mem store;

  function automatic void open_store();
    if (store == null) store = new();
  endfunction

  // Read and write a descriptor; a write by another agent also breaks every reservation on the word
  function automatic bit [63:0] mrd(bit [47:0] addr);
    open_store();
    return store.peek(addr);
  endfunction

  function automatic void mwr(bit [47:0] addr, bit [63:0] data,
                              int format = pst_tb_pkg::FMT_NONE);
    open_store();
    store.poke(addr, data, format);
  endfunction

  // Page allocators
  bit [35:0] next_pa_page = 36'h0010_0000;
  bit [35:0] next_ipa_page = 36'h0004_0000;

  function automatic bit [35:0] alloc_pa();
    bit [35:0] p = next_pa_page;
    next_pa_page = next_pa_page + 1;
    return p;
  endfunction

  // Level index and page masks
  function automatic bit [8:0] idx(bit [35:0] page, int level);
    return page[35-9*level-:9];
  endfunction

  function automatic bit [35:0] size_mask(int size);
    if (size == 2) return 36'h3ffff;
    if (size == 1) return 36'h1ff;
    return 36'h0;
  endfunction

  function automatic int size_level(int size);
    return 3 - size;
  endfunction

  // Host-format mapping, with table pages allocated from the PA pool
  localparam bit [63:0] H_TABLE = 64'h3;


  // Address of a host leaf, or zero when the tables do not reach it

  // Guest tables live in IPA space; stage 2 maps every new table page
  bit [35:0] g_s2root;
  bit g_nested;
  bit [63:0] g_tbl_s2attr = 64'h41c;  // R, W, AF, WB
  bit [63:0] g_tbl_flags = 64'h27;  // P, RW, US, A





  // Guest mapping of a VA page to an IPA page

  // Table page IPA and descriptor address of a guest level, for edits

  // Expected walk outcome
  typedef struct {
    bit [1:0] status;
    bit [1:0] size;
    bit [1:0] gsize;
    bit is_global;
    bit [35:0] ppn;
    bit [3:0] perm;
    bit [2:0] mt;
    bit dirty;
    bit fstage;
    bit [1:0] flevel;
    bit [3:0] cause;
    bit ftable;
    bit [47:0] fipa;
    int nupd;
    bit [47:0] upd_addr[12];
    bit [63:0] upd_bit[12];
  } ref_t;

  // Stage-2 or host translation of one page
  typedef struct {
    bit fault;
    bit [3:0] cause;
    bit [1:0] level;
    bit [35:0] pa4k;
    int size;
    bit r, w, x, u, g;
    bit [2:0] mt;
    bit af;
    bit [47:0] leaf_addr;
  } hres_t;




  // Reference walk: mode 0 host, 1 nested, 2 stage 2 off; acc 0 fetch, 1 load, 2 store

  // Walks and table edits live in a class so that the simulator keeps them
  // as calls instead of copying them into every caller.
  class walk_lib;
    static function automatic void hmap(bit [35:0] root, bit [35:0] page, bit [35:0] out, int size,
                                        bit [63:0] attr);
      bit [35:0] tbl = root;
      int leaf = size_level(size);
      for (int l = 0; l < leaf; l++) begin
        bit [47:0] a = {tbl, idx(page, l), 3'b000};
        bit [63:0] d = mrd(a);
        if (!d[0] || !d[1]) begin
          bit [35:0] n = alloc_pa();
          d = {16'd0, n, 12'd0} | H_TABLE;
          mwr(a, d, pst_tb_pkg::FMT_HOST);
        end
        tbl = d[47:12];
      end
      begin
        bit [47:0] a = {tbl, idx(page, leaf), 3'b000};
        bit [63:0] d = {16'd0, out & ~size_mask(size), 12'd0} | attr | 64'h1;
        if (leaf == 3) d[1] = 1'b1;
        else d[1] = 1'b0;
        mwr(a, d, pst_tb_pkg::FMT_HOST);
      end
    endfunction
    static function automatic bit [47:0] hleaf_addr(bit [35:0] root, bit [35:0] page);
      bit [35:0] tbl = root;
      for (int l = 0; l < 4; l++) begin
        bit [47:0] a = {tbl, idx(page, l), 3'b000};
        bit [63:0] d = mrd(a);
        if (!d[0]) return 48'd0;
        if (l == 3 || !d[1]) return a;
        tbl = d[47:12];
      end
      return 48'd0;
    endfunction
    static function automatic bit [35:0] ipa_to_pa(bit [35:0] ipa);
      bit [35:0] tbl = g_s2root;
      if (!g_nested) return ipa;
      for (int l = 0; l < 4; l++) begin
        bit [63:0] d = mrd({tbl, idx(ipa, l), 3'b000});
        if (!d[0]) return 36'hfffffffff;
        if (l == 3 || !d[1]) begin
          bit [35:0] m = size_mask(3 - l);
          return (d[47:12] & ~m) | (ipa & m);
        end
        tbl = d[47:12];
      end
      return 36'hfffffffff;
    endfunction
    static function automatic bit [35:0] alloc_gtable();
      bit [35:0] ipa;
      if (!g_nested) return alloc_pa();
      ipa = next_ipa_page;
      next_ipa_page = next_ipa_page + 1;
      hmap(g_s2root, ipa, alloc_pa(), 0, g_tbl_s2attr);
      return ipa;
    endfunction
    static function automatic void gwr(bit [35:0] tbl_ipa, bit [8:0] index, bit [63:0] d);
      mwr({ipa_to_pa(tbl_ipa), index, 3'b000}, d, pst_tb_pkg::FMT_GUEST);
    endfunction
    static function automatic bit [63:0] grd(bit [35:0] tbl_ipa, bit [8:0] index);
      return mrd({ipa_to_pa(tbl_ipa), index, 3'b000});
    endfunction
    static function automatic void gmap(bit [35:0] root, bit [35:0] page, bit [35:0] out, int size,
                                        bit [63:0] flags);
      bit [35:0] tbl = root;
      int leaf = size_level(size);
      for (int l = 0; l < leaf; l++) begin
        bit [63:0] d = grd(tbl, idx(page, l));
        if (!d[0] || d[7]) begin
          bit [35:0] n = alloc_gtable();
          d = {16'd0, n, 12'd0} | g_tbl_flags;
          gwr(tbl, idx(page, l), d);
        end
        tbl = d[47:12];
      end
      begin
        bit [63:0] d = {16'd0, out & ~size_mask(size), 12'd0} | flags | 64'h1;
        if (leaf != 3) d[7] = 1'b1;
        gwr(tbl, idx(page, leaf), d);
      end
    endfunction
    static function automatic bit [35:0] gtable_of(bit [35:0] root, bit [35:0] page, int level);
      bit [35:0] tbl = root;
      for (int l = 0; l < level; l++) begin
        bit [63:0] d = grd(tbl, idx(page, l));
        tbl = d[47:12];
      end
      return tbl;
    endfunction
    static function automatic hres_t hwalk(bit [35:0] root, bit [35:0] page, bit stage2);
      hres_t h;
      bit [35:0] tbl = root;
      h = '{default: 0};
      for (int l = 0; l < 4; l++) begin
        bit [47:0] a = {tbl, idx(page, l), 3'b000};
        bit [63:0] d = mrd(a);
        bit leaf;
        bit rsvd;
        h.level = l[1:0];
        if (!d[0]) begin
          h.fault = 1;
          h.cause = 4'd1;
          return h;
        end
        leaf = (l == 3 && d[1]) || (!d[1] && (l == 1 || l == 2));
        rsvd = (d[63:48] != 0) || d[11] || (!d[1] && (l == 0 || l == 3)) ||
            (!d[1] && l == 1 && d[29:12] != 0) || (!d[1] && l == 2 && d[20:12] != 0) ||
            (leaf && d[9:7] > 4);
        if (rsvd) begin
          h.fault = 1;
          h.cause = 4'd2;
          return h;
        end
        if (leaf) begin
          h.size = 3 - l;
          h.pa4k = (d[47:12] & ~size_mask(h.size)) | (page & size_mask(h.size));
          h.r = d[2];
          h.w = d[3];
          h.x = d[4];
          h.u = stage2 ? 1'b1 : d[5];
          h.g = stage2 ? 1'b0 : d[6];
          h.mt = d[9:7];
          h.af = d[10];
          h.leaf_addr = a;
          return h;
        end
        tbl = d[47:12];
      end
      return h;
    endfunction
    static function automatic void ref_fault(ref ref_t r, input bit stage, input int level,
                                             input int cause, input bit table_flag,
                                             input bit [47:0] ipa);
      r.status = 2'd1;
      r.fstage = stage;
      r.flevel = level[1:0];
      r.cause  = cause[3:0];
      r.ftable = table_flag;
      r.fipa   = ipa;
      r.nupd   = 0;
    endfunction
    static function automatic void ref_upd(ref ref_t r, input bit [47:0] addr, input bit [63:0] b);
      r.upd_addr[r.nupd] = addr;
      r.upd_bit[r.nupd]  = b;
      r.nupd++;
    endfunction
    static function automatic ref_t ref_walk(int mode, bit [35:0] s1root, bit [35:0] s2root,
                                             bit [35:0] vpn, int acc, bit user);
      ref_t r;
      bit   store = (acc == 2);
      bit   fetch = (acc == 0);
      bit   load = (acc == 1);
      r = '{default: 0};
      if (mode == 0) begin
        hres_t h = hwalk(s1root, vpn, 0);
        if (h.fault) begin
          ref_fault(r, 0, h.level, h.cause, 0, 0);
          return r;
        end
        if (user && !h.u) ref_fault(r, 0, h.level, 6, 0, 0);
        else if (store && !h.w) ref_fault(r, 0, h.level, 4, 0, 0);
        else if (fetch && !h.x) ref_fault(r, 0, h.level, 5, 0, 0);
        else if (load && !h.r) ref_fault(r, 0, h.level, 3, 0, 0);
        if (r.status != 0) return r;
        r.size = h.size[1:0];
        r.gsize = h.size[1:0];
        r.is_global = h.g;
        r.ppn = h.pa4k & ~size_mask(h.size);
        r.perm = {h.u, h.x, h.w, h.r};
        r.mt = h.mt;
        r.dirty = h.w;
        if (!h.af) ref_upd(r, h.leaf_addr, 64'h400);
        return r;
      end else begin
        bit nested = (mode == 1);
        bit [35:0] tbl_ipa = s1root;
        bit [35:0] t_ipa[4];
        bit t_w[4];
        bit [1:0] t_lvl[4];
        bit [47:0] a_addr[4];
        bit a_need[4];
        bit [47:0] af_addr[5];
        bit af_need[5];
        bit accw = 1, accu = 1, accnx = 0;
        int leaf = 0;
        bit [63:0] ld;
        hres_t f;
        a_need = '{default: 0};
        af_need = '{default: 0};
        t_w = '{default: 1};
        for (int l = 0; l < 4; l++) begin
          bit [35:0] tpa = tbl_ipa;
          bit [63:0] d;
          bit rsvd;
          bit is_leaf;
          t_ipa[l] = tbl_ipa;
          if (nested) begin
            hres_t h = hwalk(s2root, tbl_ipa, 1);
            if (h.fault) begin
              ref_fault(r, 1, h.level, h.cause, 1, {tbl_ipa, idx(vpn, l), 3'b000});
              return r;
            end
            if (!h.r) begin
              ref_fault(r, 1, h.level, 3, 1, {tbl_ipa, idx(vpn, l), 3'b000});
              return r;
            end
            t_w[l] = h.w;
            t_lvl[l] = h.level;
            af_addr[l] = h.leaf_addr;
            af_need[l] = !h.af;
            tpa = h.pa4k;
          end
          a_addr[l] = {tpa, idx(vpn, l), 3'b000};
          d = mrd(a_addr[l]);
          if (!d[0]) begin
            ref_fault(r, 0, l, 1, 0, 0);
            return r;
          end
          is_leaf = (l == 3) || (d[7] && (l == 1 || l == 2));
          rsvd = (d[51:48] != 0) || (l == 0 && d[7]) || (d[7] && l == 1 && d[29:13] != 0) ||
              (d[7] && l == 2 && d[20:13] != 0);
          if (rsvd) begin
            ref_fault(r, 0, l, 2, 0, 0);
            return r;
          end
          a_need[l] = !d[5];
          accw &= d[1];
          accu &= d[2];
          accnx |= d[63];
          if (is_leaf) begin
            leaf = l;
            ld   = d;
            break;
          end
          tbl_ipa = d[47:12];
        end
        if (user && !accu) ref_fault(r, 0, leaf, 6, 0, 0);
        else if (store && !accw) ref_fault(r, 0, leaf, 4, 0, 0);
        else if (fetch && accnx) ref_fault(r, 0, leaf, 5, 0, 0);
        if (r.status != 0) return r;
        r.gsize = 2'(3 - leaf);
        r.is_global = ld[8];
        r.mt = ld[4] ? 3'd1 : (ld[3] ? 3'd3 : 3'd4);
        r.dirty = ld[6] || store;
        begin
          bit [35:0] gbase = ld[47:12] & ~size_mask(r.gsize);
          bit [35:0] ipa4k = gbase | (vpn & size_mask(r.gsize));
          if (!nested) begin
            r.size = r.gsize;
            r.ppn  = gbase;
            r.perm = {accu, !accnx, accw, 1'b1};
          end else begin
            f = hwalk(s2root, ipa4k, 1);
            if (f.fault) begin
              ref_fault(r, 1, f.level, f.cause, 0, {ipa4k, 12'd0});
              return r;
            end
            if (store && !f.w) ref_fault(r, 1, f.level, 4, 0, {ipa4k, 12'd0});
            else if (fetch && !f.x) ref_fault(r, 1, f.level, 5, 0, {ipa4k, 12'd0});
            else if (load && !f.r) ref_fault(r, 1, f.level, 3, 0, {ipa4k, 12'd0});
            if (r.status != 0) return r;
            for (int l = 0; l <= leaf; l++) begin
              if ((a_need[l] || (l == leaf && store && !ld[6])) && !t_w[l]) begin
                ref_fault(r, 1, t_lvl[l], 4, 1, {t_ipa[l], idx(vpn, l), 3'b000});
                return r;
              end
            end
            r.size = (r.gsize < f.size[1:0]) ? r.gsize : f.size[1:0];
            r.ppn  = f.pa4k & ~size_mask(r.size);
            r.perm = {accu, !accnx && f.x, accw && f.w, f.r};
            if (f.mt < r.mt) r.mt = f.mt;
            af_addr[4] = f.leaf_addr;
            af_need[4] = !f.af;
          end
        end
        for (int l = 0; l < 5; l++) if (nested && af_need[l]) ref_upd(r, af_addr[l], 64'h400);
        for (int l = 0; l <= leaf; l++) if (a_need[l]) ref_upd(r, a_addr[l], 64'h20);
        if (store && !ld[6]) ref_upd(r, a_addr[leaf], 64'h40);
        return r;
      end
    endfunction
  endclass

  function automatic void hmap(bit [35:0] root, bit [35:0] page, bit [35:0] out, int size,
                               bit [63:0] attr);
    walk_lib::hmap(root, page, out, size, attr);
  endfunction

  function automatic bit [47:0] hleaf_addr(bit [35:0] root, bit [35:0] page);
    return walk_lib::hleaf_addr(root, page);
  endfunction

  function automatic bit [35:0] ipa_to_pa(bit [35:0] ipa);
    return walk_lib::ipa_to_pa(ipa);
  endfunction

  function automatic bit [35:0] alloc_gtable();
    return walk_lib::alloc_gtable();
  endfunction

  function automatic void gwr(bit [35:0] tbl_ipa, bit [8:0] index, bit [63:0] d);
    walk_lib::gwr(tbl_ipa, index, d);
  endfunction

  function automatic bit [63:0] grd(bit [35:0] tbl_ipa, bit [8:0] index);
    return walk_lib::grd(tbl_ipa, index);
  endfunction

  function automatic void gmap(bit [35:0] root, bit [35:0] page, bit [35:0] out, int size,
                               bit [63:0] flags);
    walk_lib::gmap(root, page, out, size, flags);
  endfunction

  function automatic bit [35:0] gtable_of(bit [35:0] root, bit [35:0] page, int level);
    return walk_lib::gtable_of(root, page, level);
  endfunction

  function automatic hres_t hwalk(bit [35:0] root, bit [35:0] page, bit stage2);
    return walk_lib::hwalk(root, page, stage2);
  endfunction

  function automatic ref_t ref_walk(int mode, bit [35:0] s1root, bit [35:0] s2root, bit [35:0] vpn,
                                    int acc, bit user);
    return walk_lib::ref_walk(mode, s1root, s2root, vpn, acc, user);
  endfunction

endpackage
