// Penstemon-TLB invalidation coverage
//
// Included inside a module body after pst_defs.vh. Every agent decides
// coverage with these functions, so the L1s, the slices, the walk caches
// and the walker agree on what each descriptor removes.

// Page inside a page of the given size
function automatic pst_page_in;
  input [PN_W-1:0] page;
  input [PN_W-1:0] base;
  input [SIZE_W-1:0] size;
  begin
    case (size)
      SIZE_2M: pst_page_in = (page[PN_W-1:9] == base[PN_W-1:9]);
      SIZE_1G: pst_page_in = (page[PN_W-1:18] == base[PN_W-1:18]);
      default: pst_page_in = (page == base);
    endcase
  end
endfunction

// Page inside the region mapped by a table pointer read at a level
function automatic pst_page_in_level;
  input [PN_W-1:0] page;
  input [PN_W-1:0] base;
  input [1:0] level;
  begin
    case (level)
      2'd0: pst_page_in_level = (page[PN_W-1:27] == base[PN_W-1:27]);
      2'd1: pst_page_in_level = (page[PN_W-1:18] == base[PN_W-1:18]);
      2'd2: pst_page_in_level = (page[PN_W-1:9] == base[PN_W-1:9]);
      default: pst_page_in_level = (page == base);
    endcase
  end
endfunction

// Signature bit of a table page's IPA
function automatic [4:0] pst_sig_index;
  input [PN_W-1:0] page;
  begin
    pst_sig_index = page[4:0] ^ page[9:5] ^ page[14:10] ^ page[19:15] ^
        page[24:20] ^ page[29:25] ^ page[34:30] ^ {4'd0, page[35]};
  end
endfunction

function automatic pst_mode_guest;
  input [MODE_W-1:0] mode;
  begin
    pst_mode_guest = (mode == MODE_NESTED) || (mode == MODE_S2OFF);
  end
endfunction

// L1 and L2 translation entries
function automatic pst_inv_covers_tlb;
  input [INVD_W-1:0] desc;
  input [MODE_W-1:0] e_mode;
  input [VMID_W-1:0] e_vmid;
  input [TAGID_W-1:0] e_tagid;
  input e_global;
  input [PN_W-1:0] e_vpn;
  input [SIZE_W-1:0] e_gsize;
  reg [INV_TYPE_W-1:0] d_type;
  reg [PN_W-1:0] d_page;
  reg vmid_eq;
  reg tagid_eq;
  reg guest;
  reg host;
  reg in_page;
  begin
    d_type = desc[INVD_TYPE_LSB+:INV_TYPE_W];
    d_page = desc[INVD_PAGE_LSB+:PN_W];
    vmid_eq = (desc[INVD_VMID_LSB+:VMID_W] == e_vmid);
    tagid_eq = (desc[INVD_TAGID_LSB+:TAGID_W] == e_tagid);
    guest = pst_mode_guest(e_mode);
    host = (e_mode == MODE_HOST);
    in_page = pst_page_in(d_page, e_vpn, e_gsize);
    case (d_type)
      INV_GUEST_VA: pst_inv_covers_tlb = guest && vmid_eq && (tagid_eq || e_global) && in_page;
      INV_GUEST_PCID: pst_inv_covers_tlb = guest && vmid_eq && tagid_eq && !e_global;
      INV_GUEST_GLOBAL: pst_inv_covers_tlb = guest && vmid_eq;
      INV_GUEST_ALL: pst_inv_covers_tlb = guest && vmid_eq && !e_global;
      INV_HOST_VA: pst_inv_covers_tlb = host && (tagid_eq || e_global) && in_page;
      INV_HOST_ASID: pst_inv_covers_tlb = host && tagid_eq && !e_global;
      INV_S2_IPA: pst_inv_covers_tlb = (e_mode == MODE_NESTED) && vmid_eq;
      INV_S2_VMID: pst_inv_covers_tlb = guest && vmid_eq;
      default: pst_inv_covers_tlb = 1'b0;
    endcase
  end
endfunction

// S1WC entries
function automatic pst_inv_covers_s1wc;
  input [INVD_W-1:0] desc;
  input [MODE_W-1:0] e_mode;
  input [VMID_W-1:0] e_vmid;
  input [TAGID_W-1:0] e_tagid;
  input [PN_W-1:0] e_ipa;
  input [SIG_W-1:0] e_sig;
  input e_s2blk;
  reg [INV_TYPE_W-1:0] d_type;
  reg [PN_W-1:0] d_page;
  reg vmid_eq;
  reg tagid_eq;
  reg guest;
  reg host;
  reg ipa_hit;
  begin
    d_type = desc[INVD_TYPE_LSB+:INV_TYPE_W];
    d_page = desc[INVD_PAGE_LSB+:PN_W];
    vmid_eq = (desc[INVD_VMID_LSB+:VMID_W] == e_vmid);
    tagid_eq = (desc[INVD_TAGID_LSB+:TAGID_W] == e_tagid);
    guest = pst_mode_guest(e_mode);
    host = (e_mode == MODE_HOST);
    ipa_hit = (e_ipa == d_page) || e_sig[pst_sig_index(d_page)] || e_s2blk;
    case (d_type)
      INV_GUEST_VA: pst_inv_covers_s1wc = guest && vmid_eq && tagid_eq;
      INV_GUEST_PCID: pst_inv_covers_s1wc = guest && vmid_eq && tagid_eq;
      INV_GUEST_GLOBAL: pst_inv_covers_s1wc = guest && vmid_eq;
      INV_GUEST_ALL: pst_inv_covers_s1wc = guest && vmid_eq;
      INV_HOST_VA: pst_inv_covers_s1wc = host && tagid_eq;
      INV_HOST_ASID: pst_inv_covers_s1wc = host && tagid_eq;
      INV_S2_IPA: pst_inv_covers_s1wc = (e_mode == MODE_NESTED) && vmid_eq && ipa_hit;
      INV_S2_VMID: pst_inv_covers_s1wc = guest && vmid_eq;
      default: pst_inv_covers_s1wc = 1'b0;
    endcase
  end
endfunction

// S2WC entries, a stage-2 table pointer read at a level
function automatic pst_inv_covers_s2wc;
  // Stage-2 structures carry no tag ID, so that field of the descriptor is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input [INVD_W-1:0] desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input [VMID_W-1:0] e_vmid;
  input [PN_W-1:0] e_ipa;
  input [1:0] e_level;
  reg [INV_TYPE_W-1:0] d_type;
  reg vmid_eq;
  begin
    d_type  = desc[INVD_TYPE_LSB+:INV_TYPE_W];
    vmid_eq = (desc[INVD_VMID_LSB+:VMID_W] == e_vmid);
    case (d_type)
      INV_S2_IPA:
      pst_inv_covers_s2wc = vmid_eq && pst_page_in_level(desc[INVD_PAGE_LSB+:PN_W], e_ipa, e_level);
      INV_S2_VMID: pst_inv_covers_s2wc = vmid_eq;
      default: pst_inv_covers_s2wc = 1'b0;
    endcase
  end
endfunction

// NTLB entries
function automatic pst_inv_covers_ntlb;
  // Stage-2 structures carry no tag ID, so that field of the descriptor is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input [INVD_W-1:0] desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input [VMID_W-1:0] e_vmid;
  input [PN_W-1:0] e_ipa;
  input [SIZE_W-1:0] e_size;
  reg [INV_TYPE_W-1:0] d_type;
  reg vmid_eq;
  begin
    d_type  = desc[INVD_TYPE_LSB+:INV_TYPE_W];
    vmid_eq = (desc[INVD_VMID_LSB+:VMID_W] == e_vmid);
    case (d_type)
      INV_S2_IPA:
      pst_inv_covers_ntlb = vmid_eq && pst_page_in(desc[INVD_PAGE_LSB+:PN_W], e_ipa, e_size);
      INV_S2_VMID: pst_inv_covers_ntlb = vmid_eq;
      default: pst_inv_covers_ntlb = 1'b0;
    endcase
  end
endfunction

// Walks in flight that a descriptor makes stale
function automatic pst_inv_stales_walk;
  input [INVD_W-1:0] desc;
  input [MODE_W-1:0] w_mode;
  input [VMID_W-1:0] w_vmid;
  input [TAGID_W-1:0] w_tagid;
  input [PN_W-1:0] w_vpn;
  reg [INV_TYPE_W-1:0] d_type;
  reg vmid_eq;
  reg tagid_eq;
  reg guest;
  reg host;
  reg region_eq;
  begin
    d_type = desc[INVD_TYPE_LSB+:INV_TYPE_W];
    vmid_eq = (desc[INVD_VMID_LSB+:VMID_W] == w_vmid);
    tagid_eq = (desc[INVD_TAGID_LSB+:TAGID_W] == w_tagid);
    guest = pst_mode_guest(w_mode);
    host = (w_mode == MODE_HOST);
    region_eq = pst_page_in(desc[INVD_PAGE_LSB+:PN_W], w_vpn, SIZE_1G);
    case (d_type)
      INV_GUEST_VA: pst_inv_stales_walk = guest && vmid_eq && (tagid_eq || region_eq);
      INV_GUEST_PCID: pst_inv_stales_walk = guest && vmid_eq && tagid_eq;
      INV_GUEST_GLOBAL: pst_inv_stales_walk = guest && vmid_eq;
      INV_GUEST_ALL: pst_inv_stales_walk = guest && vmid_eq;
      INV_HOST_VA: pst_inv_stales_walk = host && (tagid_eq || region_eq);
      INV_HOST_ASID: pst_inv_stales_walk = host && tagid_eq;
      INV_S2_IPA: pst_inv_stales_walk = (w_mode == MODE_NESTED) && vmid_eq;
      INV_S2_VMID: pst_inv_stales_walk = guest && vmid_eq;
      default: pst_inv_stales_walk = 1'b0;
    endcase
  end
endfunction

// Outstanding requests that a descriptor makes answer-only
// Only the types that retire a whole context mark, and they mark by context
// alone, so that a request walked through a root or a VMID that software has
// given up is answered but never cached.
function automatic pst_inv_marks;
  // The mark ignores the page field of the descriptor.
  /* verilator lint_off UNUSEDSIGNAL */
  input [INVD_W-1:0] desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input [MODE_W-1:0] r_mode;
  input [VMID_W-1:0] r_vmid;
  input [TAGID_W-1:0] r_tagid;
  reg [INV_TYPE_W-1:0] d_type;
  reg vmid_eq;
  reg tagid_eq;
  reg guest;
  reg host;
  begin
    d_type = desc[INVD_TYPE_LSB+:INV_TYPE_W];
    vmid_eq = (desc[INVD_VMID_LSB+:VMID_W] == r_vmid);
    tagid_eq = (desc[INVD_TAGID_LSB+:TAGID_W] == r_tagid);
    guest = pst_mode_guest(r_mode);
    host = (r_mode == MODE_HOST);
    case (d_type)
      INV_GUEST_PCID: pst_inv_marks = guest && vmid_eq && tagid_eq;
      INV_GUEST_GLOBAL: pst_inv_marks = guest && vmid_eq;
      INV_GUEST_ALL: pst_inv_marks = guest && vmid_eq;
      INV_HOST_ASID: pst_inv_marks = host && tagid_eq;
      INV_S2_VMID: pst_inv_marks = guest && vmid_eq;
      default: pst_inv_marks = 1'b0;
    endcase
  end
endfunction

// The same for a packed context record
function automatic pst_inv_marks_ctx;
  input [INVD_W-1:0] desc;
  // Only the mode, VMID and tag ID of the context are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  input [CTX_W-1:0] ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    pst_inv_marks_ctx = pst_inv_marks(
        desc, ctx[CTX_MODE_LSB+:MODE_W], ctx[CTX_VMID_LSB+:VMID_W], ctx[CTX_TAGID_LSB+:TAGID_W]);
  end
endfunction

// Fill acceptance by epoch. A fill one epoch old is kept only after a
// single-descriptor batch that does not cover it; the caller passes that
// coverage in.
function automatic pst_epoch_accept;
  input [EPOCH_W-1:0] fill_epoch;
  input [EPOCH_W-1:0] cur_epoch;
  input last_single;
  input last_covers;
  reg [EPOCH_W-1:0] delta;
  begin
    delta = fill_epoch - cur_epoch;
    if (delta == {EPOCH_W{1'b0}} || delta == {{(EPOCH_W - 1) {1'b0}}, 1'b1})
      pst_epoch_accept = 1'b1;
    else if (delta == {EPOCH_W{1'b1}}) pst_epoch_accept = last_single && !last_covers;
    else pst_epoch_accept = 1'b0;
  end
endfunction
