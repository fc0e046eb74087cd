// Page-table builder for the guest and host formats

typedef struct {
  bit rw;
  bit us;
  bit nx;
  bit g;
  bit pcd;
  bit pwt;
  bit a;
  bit d;
} gattr_t;

typedef struct {
  bit       r;
  bit       w;
  bit       x;
  bit       u;
  bit       g;
  bit [2:0] mt;
  bit       af;
} hattr_t;

class pst_builder;
  pst_mem        mem;
  bit     [35:0] next_table_pa;
  bit     [35:0] next_table_ipa;
  bit            table_af;
  bit            table_a;
  int            table_pages;

  function new(pst_mem m);
    mem = m;
    next_table_pa = 36'h00F0_0000_0;
    next_table_ipa = 36'h0000_8000_0;
    table_af = 0;
    table_a = 0;
    table_pages = 0;
  endfunction

  function automatic gattr_t gattr(bit rw = 1, bit us = 1, bit nx = 0, bit g = 0, bit pcd = 0,
                                   bit pwt = 0, bit a = 0, bit d = 0);
    gattr_t r;
    r.rw  = rw;
    r.us  = us;
    r.nx  = nx;
    r.g   = g;
    r.pcd = pcd;
    r.pwt = pwt;
    r.a   = a;
    r.d   = d;
    return r;
  endfunction

  function automatic hattr_t hattr(bit r = 1, bit w = 1, bit x = 1, bit u = 1, bit g = 0,
                                   bit [2:0] mt = MT_WB, bit af = 0);
    hattr_t h;
    h.r  = r;
    h.w  = w;
    h.x  = x;
    h.u  = u;
    h.g  = g;
    h.mt = mt;
    h.af = af;
    return h;
  endfunction

  function bit [35:0] alloc_pa_page();
    bit [35:0] p = next_table_pa;
    next_table_pa++;
    table_pages++;
    return p;
  endfunction

  function automatic bit [8:0] index(bit [47:0] addr, int level);
    return addr[47-9*level-:9];
  endfunction

  function automatic int size_level(bit [1:0] size);
    return size == SIZE_1G ? 1 : (size == SIZE_2M ? 2 : 3);
  endfunction

  // Descriptor encodings
  function automatic bit [63:0] host_table(bit [35:0] next);
    return {16'd0, next, 12'h003};
  endfunction

  function automatic bit [63:0] host_leaf(bit [47:0] pa, int level, hattr_t h);
    bit [63:0] d = 0;
    d[47:12] = pa[47:12];
    d[HD_VALID] = 1;
    d[HD_TABLE] = (level == 3);
    d[HD_R] = h.r;
    d[HD_W] = h.w;
    d[HD_X] = h.x;
    d[HD_U] = h.u;
    d[HD_G] = h.g;
    d[HD_MT_MSB:HD_MT_LSB] = h.mt;
    d[HD_AF] = h.af;
    return d;
  endfunction

  function automatic bit [63:0] guest_table(bit [35:0] next, bit a);
    bit [63:0] d = 0;
    d[47:12] = next;
    d[GD_P]  = 1;
    d[GD_RW] = 1;
    d[GD_US] = 1;
    d[GD_A]  = a;
    return d;
  endfunction

  function automatic bit [63:0] guest_leaf(bit [47:0] ipa, int level, gattr_t g);
    bit [63:0] d = 0;
    d[47:12]  = ipa[47:12];
    d[GD_P]   = 1;
    d[GD_RW]  = g.rw;
    d[GD_US]  = g.us;
    d[GD_PWT] = g.pwt;
    d[GD_PCD] = g.pcd;
    d[GD_A]   = g.a;
    d[GD_D]   = g.d;
    d[GD_PS]  = (level != 3);
    d[GD_G]   = g.g;
    d[GD_NX]  = g.nx;
    return d;
  endfunction

  // Host-format tables
  function bit [35:0] new_host_root();
    return alloc_pa_page();
  endfunction

  // Address of the host descriptor at a level, creating tables on the way
  function bit [47:0] host_slot(bit [35:0] root, bit [47:0] addr, int level, bit create = 1);
    bit [35:0] page = root;
    bit [47:0] slot;
    bit [63:0] d;
    for (int lv = 0; lv < level; lv++) begin
      slot = {page, 12'h000} + {index(addr, lv), 3'b000};
      d = mem.peek(slot);
      if (!d[HD_VALID] || !d[HD_TABLE] || d[63:48] != 0) begin
        if (!create) return 48'd0;
        d = host_table(alloc_pa_page());
        mem.poke(slot, d, FMT_HOST);
      end
      page = d[47:12];
    end
    return {page, 12'h000} + {index(addr, level), 3'b000};
  endfunction

  function void host_map(bit [35:0] root, bit [47:0] addr, bit [47:0] pa, bit [1:0] size,
                         hattr_t h);
    int level = size_level(size);
    mem.poke(host_slot(root, addr, level), host_leaf(pa, level, h), FMT_HOST);
  endfunction

  // Stage-2 translation of an IPA on the current tables
  function bit [47:0] s2_translate(bit [35:0] root, bit [47:0] ipa);
    bit [35:0] page = root;
    bit [63:0] d;
    for (int lv = 0; lv < 4; lv++) begin
      d = mem.peek({page, 12'h000} + {index(ipa, lv), 3'b000});
      if (!d[HD_VALID]) begin
        $display("[%0t] BUILDER: IPA %h not mapped in stage 2 (root %h)", $time, ipa, root);
        return 48'hFFFF_FFFF_F000 | ipa[11:0];
      end
      if (lv < 3 && d[HD_TABLE]) begin
        page = d[47:12];
        continue;
      end
      case (lv)
        1: return {d[47:30], ipa[29:0]};
        2: return {d[47:21], ipa[20:0]};
        default: return {d[47:12], ipa[11:0]};
      endcase
    end
    return 0;
  endfunction

  // A new guest table page, mapped by stage 2 when nested
  function bit [35:0] new_guest_table(bit nested, bit [35:0] s2root);
    bit [35:0] pa_page = alloc_pa_page();
    bit [35:0] ipa_page;
    if (!nested) return pa_page;
    ipa_page = next_table_ipa;
    next_table_ipa++;
    host_map(s2root, {ipa_page, 12'h000}, {pa_page, 12'h000}, SIZE_4K, hattr(
             1, 1, 0, 0, 0, MT_WB, table_af));
    return ipa_page;
  endfunction

  function bit [47:0] guest_pa(bit nested, bit [35:0] s2root, bit [47:0] ipa);
    return nested ? s2_translate(s2root, ipa) : ipa;
  endfunction

  // Physical address of the guest descriptor at a level, creating tables on the way
  function bit [47:0] guest_slot(bit nested, bit [35:0] s2root, bit [35:0] groot, bit [47:0] va,
                                 int level, bit create = 1);
    bit [35:0] page = groot;
    bit [47:0] slot;
    bit [63:0] d;
    for (int lv = 0; lv < level; lv++) begin
      slot = guest_pa(nested, s2root, {page, 12'h000} + {index(va, lv), 3'b000});
      d = mem.peek(slot);
      if (!d[GD_P] || d[GD_PS] || d[51:48] != 0) begin
        if (!create) return 48'd0;
        d = guest_table(new_guest_table(nested, s2root), table_a);
        mem.poke(slot, d, FMT_GUEST);
      end
      page = d[47:12];
    end
    return guest_pa(nested, s2root, {page, 12'h000} + {index(va, level), 3'b000});
  endfunction

  // IPA of the guest descriptor at a level
  function bit [47:0] guest_slot_ipa(bit nested, bit [35:0] s2root, bit [35:0] groot, bit [47:0] va,
                                     int level);
    bit [35:0] page = groot;
    bit [63:0] d;
    for (int lv = 0; lv < level; lv++) begin
      d = mem.peek(guest_pa(nested, s2root, {page, 12'h000} + {index(va, lv), 3'b000}));
      page = d[47:12];
    end
    return {page, 12'h000} + {index(va, level), 3'b000};
  endfunction

  function void guest_map(bit nested, bit [35:0] s2root, bit [35:0] groot, bit [47:0] va,
                          bit [47:0] ipa, bit [1:0] size, gattr_t g);
    int level = size_level(size);
    mem.poke(guest_slot(nested, s2root, groot, va, level), guest_leaf(ipa, level, g), FMT_GUEST);
  endfunction

  function bit [35:0] new_guest_root(bit nested, bit [35:0] s2root);
    return new_guest_table(nested, s2root);
  endfunction

  // Raw write of a descriptor
  function void set_word(bit [47:0] pa, bit [63:0] value, int format);
    mem.poke(pa, value, format);
  endfunction
endclass
