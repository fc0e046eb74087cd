// Nested walk contexts

module pst_walk (
    clk,
    rst_n,
    wreq_valid,
    wreq_ready,
    wreq,
    wrsp_valid,
    wrsp_mshr,
    wrsp_rec,
    wcancel,
    cancel_count,
    s1_lk_valid,
    s1_lk_key,
    s1_rsp,
    s2_lk_valid,
    s2_lk_vmid,
    s2_lk_ipa,
    s2_rsp,
    s1_fill_valid,
    s1_fill,
    s1_fill_epoch,
    s2wc_fill_valid,
    s2wc_fill,
    s2wc_fill_epoch,
    ntlb_fill_valid,
    ntlb_fill,
    ntlb_fill_epoch,
    rd_valid,
    rd_ready,
    rd_ctx,
    rd_addr,
    rd_rsp_valid,
    rd_rsp_ctx,
    rd_rsp_data,
    rd_rsp_poison,
    cancel_valid,
    cancel_ctx,
    ad_valid,
    ad_ready,
    ad_ctx,
    ad_addr,
    ad_expect,
    ad_set,
    ad_host,
    ad_rsp_valid,
    ad_rsp_ctx,
    ad_rsp_status,
    stale,
    sdn_bc_valid,
    sdn_bc_desc,
    sdn_bc_epoch,
    sdn_bc_first,
    sdn_bc_last,
    sdn_bc_single,
    inv_ack,
    old_fill,
    csr_walk_timeout,
    ras_valid,
    ras_event
);

  parameter NUM_SLICES = 4;
  parameter NUM_WALKERS = 8;

  `include "pst_defs.vh"
  `include "pst_inv_match.vh"

  localparam PH_W = 4;
  localparam [1:0] EV_S1 = 2'd0;
  localparam [1:0] EV_S2 = 2'd1;
  localparam [1:0] EV_RD = 2'd2;
  localparam DATA_W = S1R_W_TOTAL;
  localparam NSLOT = 5;
  localparam ITEM_W = 4;
  localparam [ITEM_W-1:0] ITEM_A0 = 4'd5;
  localparam [ITEM_W-1:0] ITEM_D = 4'd9;

  input clk;
  input rst_n;
  input [NUM_SLICES-1:0] wreq_valid;
  output [NUM_SLICES-1:0] wreq_ready;
  input [NUM_SLICES*WREQ_W-1:0] wreq;
  output [NUM_SLICES-1:0] wrsp_valid;
  output [MSHR_ID_W-1:0] wrsp_mshr;
  output [RREC_W-1:0] wrsp_rec;
  input [NUM_SLICES*MSHR_SLOTS-1:0] wcancel;
  output cancel_count;
  output s1_lk_valid;
  output [S1K_W-1:0] s1_lk_key;
  input [S1R_W_TOTAL-1:0] s1_rsp;
  output s2_lk_valid;
  output [VMID_W-1:0] s2_lk_vmid;
  output [PN_W-1:0] s2_lk_ipa;
  input [S2R_W_TOTAL-1:0] s2_rsp;
  output s1_fill_valid;
  output [S1F_W-1:0] s1_fill;
  output [EPOCH_W-1:0] s1_fill_epoch;
  output s2wc_fill_valid;
  output [S2F_W-1:0] s2wc_fill;
  output [EPOCH_W-1:0] s2wc_fill_epoch;
  output ntlb_fill_valid;
  output [NTF_W-1:0] ntlb_fill;
  output [EPOCH_W-1:0] ntlb_fill_epoch;
  output rd_valid;
  input rd_ready;
  output [WCTX_W-1:0] rd_ctx;
  output [PA_W-1:0] rd_addr;
  input rd_rsp_valid;
  input [WCTX_W-1:0] rd_rsp_ctx;
  input [DESC_W-1:0] rd_rsp_data;
  input rd_rsp_poison;
  output cancel_valid;
  output [WCTX_W-1:0] cancel_ctx;
  output ad_valid;
  input ad_ready;
  output [WCTX_W-1:0] ad_ctx;
  output [PA_W-1:0] ad_addr;
  output [DESC_W-1:0] ad_expect;
  output [DESC_W-1:0] ad_set;
  output ad_host;
  input ad_rsp_valid;
  input [WCTX_W-1:0] ad_rsp_ctx;
  input [AD_ST_W-1:0] ad_rsp_status;
  output [NUM_WALKERS-1:0] stale;
  input sdn_bc_valid;
  input [INVD_W-1:0] sdn_bc_desc;
  input [EPOCH_W-1:0] sdn_bc_epoch;
  // The walker takes the new epoch after the last descriptor, so it needs
  // neither the first-descriptor mark nor the batch size.
  /* verilator lint_off UNUSEDSIGNAL */
  input sdn_bc_first;
  input sdn_bc_single;
  /* verilator lint_on UNUSEDSIGNAL */
  input sdn_bc_last;
  output inv_ack;
  output old_fill;
  input [CSR_TIMEOUT_W-1:0] csr_walk_timeout;
  output ras_valid;
  output [RASE_W-1:0] ras_event;

  integer ctx_dec;
  integer slice_sel;
  integer level_idx;
  integer ctx_dat;
  integer slice_cancel;

  // Error record
  function automatic [RREC_W-1:0] walk_error;
    input [CAUSE_W-1:0] cause;
    begin
      walk_error = {RREC_W{1'b0}};
      walk_error[RREC_STATUS_LSB+:STATUS_W] = STATUS_ERROR;
      walk_error[RREC_FCAUSE_LSB+:CAUSE_W] = cause;
    end
  endfunction

  // Request fields of each context
  reg [SLICE_ID_W-1:0] w_slice[0:NUM_WALKERS-1];
  reg [MSHR_ID_W-1:0] w_mshr[0:NUM_WALKERS-1];
  reg [PN_W-1:0] w_vpn[0:NUM_WALKERS-1];
  reg [ACC_W-1:0] w_acc[0:NUM_WALKERS-1];
  reg w_user[0:NUM_WALKERS-1];
  reg [CORE_W-1:0] w_core[0:NUM_WALKERS-1];
  reg [MODE_W-1:0] w_mode[0:NUM_WALKERS-1];
  reg [VMID_W-1:0] w_vmid[0:NUM_WALKERS-1];
  reg [TAGID_W-1:0] w_tagid[0:NUM_WALKERS-1];
  reg [PN_W-1:0] w_s1root[0:NUM_WALKERS-1];
  reg [PN_W-1:0] w_s2root[0:NUM_WALKERS-1];

  // Attempt data of each context
  reg [1:0] w_ev[0:NUM_WALKERS-1];
  reg [DATA_W-1:0] w_data[0:NUM_WALKERS-1];
  reg w_poison[0:NUM_WALKERS-1];
  reg w_rd_stage2[0:NUM_WALKERS-1];
  reg [PA_W-1:0] w_rd_addr[0:NUM_WALKERS-1];
  reg [1:0] w_glevel[0:NUM_WALKERS-1];
  reg [PN_W-1:0] w_gtbl_ipa[0:NUM_WALKERS-1];
  reg [PN_W-1:0] w_gtbl_pa[0:NUM_WALKERS-1];
  reg w_accw[0:NUM_WALKERS-1];
  reg w_accu[0:NUM_WALKERS-1];
  reg w_accnx[0:NUM_WALKERS-1];
  reg [SIG_W-1:0] w_sig[0:NUM_WALKERS-1];
  reg w_s2blk[0:NUM_WALKERS-1];
  reg [2:0] w_s2tgt[0:NUM_WALKERS-1];
  reg [PN_W-1:0] w_s2ipa[0:NUM_WALKERS-1];
  reg [1:0] w_s2level[0:NUM_WALKERS-1];
  reg [1:0] w_gleaf_level[0:NUM_WALKERS-1];
  reg [SIZE_W-1:0] w_gleaf_size[0:NUM_WALKERS-1];
  reg w_gleaf_w[0:NUM_WALKERS-1];
  reg w_gleaf_x[0:NUM_WALKERS-1];
  reg w_gleaf_u[0:NUM_WALKERS-1];
  reg [MT_W-1:0] w_gleaf_mt[0:NUM_WALKERS-1];
  reg w_gleaf_g[0:NUM_WALKERS-1];
  reg w_gleaf_d[0:NUM_WALKERS-1];
  reg [4*PA_W-1:0] w_gd_addr[0:NUM_WALKERS-1];
  reg [4*DESC_W-1:0] w_gd_val[0:NUM_WALKERS-1];
  reg [4*PN_W-1:0] w_gt_ipa[0:NUM_WALKERS-1];
  reg [NSLOT*3-1:0] w_s2r_perm[0:NUM_WALKERS-1];
  reg [NSLOT*SIZE_W-1:0] w_s2r_size[0:NUM_WALKERS-1];
  reg [NSLOT-1:0] w_s2r_known[0:NUM_WALKERS-1];
  reg [NSLOT*PN_W-1:0] w_s2r_ipa[0:NUM_WALKERS-1];
  reg [NSLOT*PN_W-1:0] w_s2r_ppn[0:NUM_WALKERS-1];
  reg [NSLOT*MT_W-1:0] w_s2r_mt[0:NUM_WALKERS-1];
  reg [NSLOT*PA_W-1:0] w_af_addr[0:NUM_WALKERS-1];
  reg [NSLOT*DESC_W-1:0] w_af_val[0:NUM_WALKERS-1];
  reg [NSLOT*2-1:0] w_s2wcf_level[0:NUM_WALKERS-1];
  reg [NSLOT*PN_W-1:0] w_s2wcf_pa[0:NUM_WALKERS-1];
  reg [S1R_W_TOTAL-1:0] w_s1f_data[0:NUM_WALKERS-1];
  reg [RREC_W-1:0] w_rec[0:NUM_WALKERS-1];
  reg [RAS_CLASS_W-1:0] w_ras_class[0:NUM_WALKERS-1];
  reg [PA_W-1:0] w_ras_addr[0:NUM_WALKERS-1];
  reg [PA_W-1:0] w_ad_addr[0:NUM_WALKERS-1];

  // Control signals
  wire [NUM_SLICES-1:0] wreq_grant;
  wire [NUM_WALKERS-1:0] alloc_take;
  wire [WCTX_W-1:0] s1lk_sel;
  wire [NUM_WALKERS-1:0] s1_take;
  wire [WCTX_W-1:0] s2lk_sel;
  wire [NUM_WALKERS-1:0] s2_take;
  wire rd_load;
  wire [WCTX_W-1:0] rd_sel;
  wire [NUM_WALKERS-1:0] rd_take;
  wire ad_load;
  wire [WCTX_W-1:0] ad_sel;
  wire [ITEM_W-1:0] ad_item;
  wire [NUM_WALKERS-1:0] ad_grant_take;
  wire [NUM_WALKERS-1:0] ad_rsp_take;
  wire [NUM_WALKERS-1:0] tmo_take;
  wire [WCTX_W-1:0] eng_ctx;
  wire eng_nocache;
  wire [3:0] eng_ga_need;
  wire eng_dneed;
  wire [NUM_WALKERS-1:0] step_take;
  wire done_valid;
  wire [WCTX_W-1:0] done_sel;
  wire done_ras_valid;
  wire [NUM_WALKERS-1:0] mark;
  wire [NUM_WALKERS-1:0] cancel;
  wire s1f_valid;
  wire [WCTX_W-1:0] s1f_sel;
  wire s2wcf_valid;
  wire [WCTX_W-1:0] s2wcf_sel;
  wire [2:0] s2wcf_slot;
  wire ntf_valid;
  wire [WCTX_W-1:0] ntf_sel;
  wire [2:0] ntf_slot;

  // Match broadcasts and cancels, and read the outcome of each context
  reg [NUM_WALKERS-1:0] stale_match;
  reg [NUM_WALKERS-1:0] mark_match;
  reg [NUM_WALKERS-1:0] rec_ok;
  reg [NUM_WALKERS-1:0] rec_error;
  reg [NUM_WALKERS-1:0] cancel_match;

  always @* begin
    for (ctx_dec = 0; ctx_dec < NUM_WALKERS; ctx_dec = ctx_dec + 1) begin
      cancel_match[ctx_dec] = 1'b0;
      for (slice_cancel = 0; slice_cancel < NUM_SLICES; slice_cancel = slice_cancel + 1) begin
        if (w_slice[ctx_dec] == slice_cancel[SLICE_ID_W-1:0]) begin
          cancel_match[ctx_dec] = wcancel[slice_cancel*MSHR_SLOTS+{{(32 - MSHR_ID_W) {1'b0}}, w_mshr[ctx_dec]}];
        end
      end
      stale_match[ctx_dec] = sdn_bc_valid && pst_inv_stales_walk(
          sdn_bc_desc, w_mode[ctx_dec], w_vmid[ctx_dec], w_tagid[ctx_dec], w_vpn[ctx_dec]);
      mark_match[ctx_dec] = sdn_bc_valid &&
          pst_inv_marks(sdn_bc_desc, w_mode[ctx_dec], w_vmid[ctx_dec], w_tagid[ctx_dec]);
      rec_ok[ctx_dec] = (w_rec[ctx_dec][RREC_STATUS_LSB+:STATUS_W] == STATUS_OK);
      rec_error[ctx_dec] = (w_rec[ctx_dec][RREC_STATUS_LSB+:STATUS_W] == STATUS_ERROR);
    end
  end

  // Take the granted slice request
  // Compare every slice request with the descriptor ahead of the grant, to
  // keep the compare off the grant path. A request taken in the cycle of a
  // descriptor is in no context yet, so it is marked here.
  reg [WREQ_W-1:0] alloc_req;
  reg [SLICE_ID_W-1:0] alloc_slice;
  reg alloc_mark;
  reg [NUM_SLICES-1:0] wreq_mark;

  always @* begin
    alloc_req   = {WREQ_W{1'b0}};
    alloc_slice = {SLICE_ID_W{1'b0}};
    alloc_mark  = 1'b0;
    for (slice_sel = 0; slice_sel < NUM_SLICES; slice_sel = slice_sel + 1) begin
      wreq_mark[slice_sel] = wreq[slice_sel*WREQ_W+MREQ_MARK_LSB] || (sdn_bc_valid && pst_inv_marks_ctx(
          sdn_bc_desc, wreq[slice_sel*WREQ_W+MREQ_CTX_LSB+:CTX_W]));
      if (wreq_grant[slice_sel]) begin
        alloc_req   = alloc_req | wreq[slice_sel*WREQ_W+:WREQ_W];
        alloc_slice = alloc_slice | slice_sel[SLICE_ID_W-1:0];
        alloc_mark  = alloc_mark | wreq_mark[slice_sel];
      end
    end
  end

  wire [CTX_W-1:0] alloc_ctx = alloc_req[MREQ_CTX_LSB+:CTX_W];

  // Build the update of the granted context
  reg [PA_W-1:0] ad_item_addr;
  reg [DESC_W-1:0] ad_item_expect;
  reg [DESC_W-1:0] ad_item_set;
  reg ad_item_host;
  wire [1:0] ad_leaf_level = w_gleaf_level[ad_sel];
  wire [1:0] ad_item_lvl = ad_item[1:0] - ITEM_A0[1:0];

  always @* begin
    ad_item_host = 1'b0;
    ad_item_set = 64'd1 << GD_D;
    ad_item_addr = w_gd_addr[ad_sel][ad_leaf_level*PA_W+:PA_W];
    ad_item_expect = w_gd_val[ad_sel][ad_leaf_level*DESC_W+:DESC_W];
    if (ad_item < NSLOT[ITEM_W-1:0]) begin
      ad_item_host = 1'b1;
      ad_item_set = 64'd1 << HD_AF;
      ad_item_addr = w_af_addr[ad_sel][ad_item*PA_W+:PA_W];
      ad_item_expect = w_af_val[ad_sel][ad_item*DESC_W+:DESC_W];
    end else if (ad_item != ITEM_D) begin
      ad_item_set = 64'd1 << GD_A;
      ad_item_addr = w_gd_addr[ad_sel][ad_item_lvl*PA_W+:PA_W];
      ad_item_expect = w_gd_val[ad_sel][ad_item_lvl*DESC_W+:DESC_W];
    end
  end

  // Step engine, on the context granted in the previous cycle
  wire [PH_W-1:0] nx_phase;
  wire nx_restart;
  wire nx_rd_stage2;
  wire [PA_W-1:0] nx_rd_addr;
  wire [1:0] nx_glevel;
  wire [PN_W-1:0] nx_gtbl_ipa;
  wire [PN_W-1:0] nx_gtbl_pa;
  wire nx_accw;
  wire nx_accu;
  wire nx_accnx;
  wire [SIG_W-1:0] nx_sig;
  wire nx_s2blk;
  wire [2:0] nx_s2tgt;
  wire [PN_W-1:0] nx_s2ipa;
  wire [1:0] nx_s2level;
  wire nx_gleaf_we;
  wire [1:0] nx_gleaf_level;
  wire [SIZE_W-1:0] nx_gleaf_size;
  wire nx_gleaf_w;
  wire nx_gleaf_x;
  wire nx_gleaf_u;
  wire [MT_W-1:0] nx_gleaf_mt;
  wire nx_gleaf_g;
  wire nx_gleaf_d;
  wire gd_we;
  wire [1:0] gd_idx;
  wire [PA_W-1:0] gd_addr;
  wire [DESC_W-1:0] gd_val;
  wire gd_aneed;
  wire [PN_W-1:0] gd_tipa;
  wire dneed_we;
  wire dneed_val;
  wire s2r_we;
  wire [2:0] s2r_idx;
  wire [2:0] s2r_perm;
  wire [SIZE_W-1:0] s2r_size;
  wire s2r_known;
  wire s2r_fill;
  wire [PN_W-1:0] s2r_ipa;
  wire [PN_W-1:0] s2r_ppn;
  wire [MT_W-1:0] s2r_mt;
  wire af_we;
  wire [2:0] af_idx;
  wire af_need;
  wire [PA_W-1:0] af_addr;
  wire [DESC_W-1:0] af_val;
  wire s2wcf_we;
  wire [2:0] s2wcf_idx;
  wire [1:0] s2wcf_level;
  wire [PN_W-1:0] s2wcf_pa;
  wire s1f_we;
  wire [S1R_W_TOTAL-1:0] s1f_data;
  wire [RREC_W-1:0] nx_rec;
  wire nx_ras_valid;
  wire [RAS_CLASS_W-1:0] nx_ras_class;
  wire [PA_W-1:0] nx_ras_addr;

  // Stage-2 permission and size of the four table pages
  reg [3:0] eng_s2r_w;
  reg [4*SIZE_W-1:0] eng_s2r_size;

  always @* begin
    for (level_idx = 0; level_idx < 4; level_idx = level_idx + 1) begin
      eng_s2r_w[level_idx] = w_s2r_perm[eng_ctx][level_idx*3+PERM_W_BIT];
      eng_s2r_size[level_idx*SIZE_W+:SIZE_W] = w_s2r_size[eng_ctx][level_idx*SIZE_W+:SIZE_W];
    end
  end

  pst_walk_step u_step (
      .st_ev(w_ev[eng_ctx]),
      .st_data(w_data[eng_ctx]),
      .st_poison(w_poison[eng_ctx]),
      .st_rd_stage2(w_rd_stage2[eng_ctx]),
      .st_rd_addr(w_rd_addr[eng_ctx]),
      .st_mode(w_mode[eng_ctx]),
      .st_vpn(w_vpn[eng_ctx]),
      .st_acc(w_acc[eng_ctx]),
      .st_user(w_user[eng_ctx]),
      .st_s1root(w_s1root[eng_ctx]),
      .st_s2root(w_s2root[eng_ctx]),
      .st_nocache(eng_nocache),
      .st_glevel(w_glevel[eng_ctx]),
      .st_gtbl_ipa(w_gtbl_ipa[eng_ctx]),
      .st_gtbl_pa(w_gtbl_pa[eng_ctx]),
      .st_accw(w_accw[eng_ctx]),
      .st_accu(w_accu[eng_ctx]),
      .st_accnx(w_accnx[eng_ctx]),
      .st_sig(w_sig[eng_ctx]),
      .st_s2blk(w_s2blk[eng_ctx]),
      .st_s2tgt(w_s2tgt[eng_ctx]),
      .st_s2ipa(w_s2ipa[eng_ctx]),
      .st_s2level(w_s2level[eng_ctx]),
      .st_gleaf_level(w_gleaf_level[eng_ctx]),
      .st_gleaf_size(w_gleaf_size[eng_ctx]),
      .st_gleaf_w(w_gleaf_w[eng_ctx]),
      .st_gleaf_x(w_gleaf_x[eng_ctx]),
      .st_gleaf_u(w_gleaf_u[eng_ctx]),
      .st_gleaf_mt(w_gleaf_mt[eng_ctx]),
      .st_gleaf_g(w_gleaf_g[eng_ctx]),
      .st_gleaf_d(w_gleaf_d[eng_ctx]),
      .st_ga_need(eng_ga_need),
      .st_dneed(eng_dneed),
      .st_gt_ipa(w_gt_ipa[eng_ctx]),
      .st_s2r_w(eng_s2r_w),
      .st_s2r_known(w_s2r_known[eng_ctx][3:0]),
      .st_s2r_size(eng_s2r_size),
      .nx_phase(nx_phase),
      .nx_restart(nx_restart),
      .nx_rd_stage2(nx_rd_stage2),
      .nx_rd_addr(nx_rd_addr),
      .nx_glevel(nx_glevel),
      .nx_gtbl_ipa(nx_gtbl_ipa),
      .nx_gtbl_pa(nx_gtbl_pa),
      .nx_accw(nx_accw),
      .nx_accu(nx_accu),
      .nx_accnx(nx_accnx),
      .nx_sig(nx_sig),
      .nx_s2blk(nx_s2blk),
      .nx_s2tgt(nx_s2tgt),
      .nx_s2ipa(nx_s2ipa),
      .nx_s2level(nx_s2level),
      .nx_gleaf_we(nx_gleaf_we),
      .nx_gleaf_level(nx_gleaf_level),
      .nx_gleaf_size(nx_gleaf_size),
      .nx_gleaf_w(nx_gleaf_w),
      .nx_gleaf_x(nx_gleaf_x),
      .nx_gleaf_u(nx_gleaf_u),
      .nx_gleaf_mt(nx_gleaf_mt),
      .nx_gleaf_g(nx_gleaf_g),
      .nx_gleaf_d(nx_gleaf_d),
      .gd_we(gd_we),
      .gd_idx(gd_idx),
      .gd_addr(gd_addr),
      .gd_val(gd_val),
      .gd_aneed(gd_aneed),
      .gd_tipa(gd_tipa),
      .dneed_we(dneed_we),
      .dneed_val(dneed_val),
      .s2r_we(s2r_we),
      .s2r_idx(s2r_idx),
      .s2r_perm(s2r_perm),
      .s2r_size(s2r_size),
      .s2r_known(s2r_known),
      .s2r_fill(s2r_fill),
      .s2r_ipa(s2r_ipa),
      .s2r_ppn(s2r_ppn),
      .s2r_mt(s2r_mt),
      .af_we(af_we),
      .af_idx(af_idx),
      .af_need(af_need),
      .af_addr(af_addr),
      .af_val(af_val),
      .s2wcf_we(s2wcf_we),
      .s2wcf_idx(s2wcf_idx),
      .s2wcf_level(s2wcf_level),
      .s2wcf_pa(s2wcf_pa),
      .s1f_we(s1f_we),
      .s1f_data(s1f_data),
      .nx_rec(nx_rec),
      .nx_ras_valid(nx_ras_valid),
      .nx_ras_class(nx_ras_class),
      .nx_ras_addr(nx_ras_addr)
  );

  // Phases, arbiters and timeout
  pst_walk_ctl #(
      .NUM_SLICES (NUM_SLICES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .wreq_valid(wreq_valid),
      .wreq_ready(wreq_ready),
      .wreq_grant(wreq_grant),
      .alloc_take(alloc_take),
      .alloc_mark(alloc_mark),
      .stale_match(stale_match),
      .mark_match(mark_match),
      .cancel_match(cancel_match),
      .rec_ok(rec_ok),
      .rec_error(rec_error),
      .s1lk_valid(s1_lk_valid),
      .s1lk_sel(s1lk_sel),
      .s1_take(s1_take),
      .s2lk_valid(s2_lk_valid),
      .s2lk_sel(s2lk_sel),
      .s2_take(s2_take),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_ctx(rd_ctx),
      .rd_load(rd_load),
      .rd_sel(rd_sel),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ctx(rd_rsp_ctx),
      .rd_take(rd_take),
      .ad_valid(ad_valid),
      .ad_ready(ad_ready),
      .ad_ctx(ad_ctx),
      .ad_load(ad_load),
      .ad_sel(ad_sel),
      .ad_item(ad_item),
      .ad_grant_take(ad_grant_take),
      .ad_rsp_valid(ad_rsp_valid),
      .ad_rsp_ctx(ad_rsp_ctx),
      .ad_rsp_status(ad_rsp_status),
      .ad_rsp_take(ad_rsp_take),
      .cancel_valid(cancel_valid),
      .cancel_ctx(cancel_ctx),
      .tmo_take(tmo_take),
      .csr_walk_timeout(csr_walk_timeout),
      .eng_ctx(eng_ctx),
      .eng_nocache(eng_nocache),
      .eng_ga_need(eng_ga_need),
      .eng_dneed(eng_dneed),
      .step_take(step_take),
      .nx_phase(nx_phase),
      .nx_restart(nx_restart),
      .nx_ras_valid(nx_ras_valid),
      .gd_we(gd_we),
      .gd_idx(gd_idx),
      .gd_aneed(gd_aneed),
      .dneed_we(dneed_we),
      .dneed_val(dneed_val),
      .af_we(af_we),
      .af_idx(af_idx),
      .af_need(af_need),
      .s2r_we(s2r_we),
      .s2r_idx(s2r_idx),
      .s2r_fill(s2r_fill),
      .s2wcf_we(s2wcf_we),
      .s2wcf_idx(s2wcf_idx),
      .s1f_we(s1f_we),
      .done_valid(done_valid),
      .done_sel(done_sel),
      .done_ras_valid(done_ras_valid),
      .s1f_valid(s1f_valid),
      .s1f_sel(s1f_sel),
      .s2wcf_valid(s2wcf_valid),
      .s2wcf_sel(s2wcf_sel),
      .s2wcf_slot(s2wcf_slot),
      .ntf_valid(ntf_valid),
      .ntf_sel(ntf_sel),
      .ntf_slot(ntf_slot),
      .stale(stale),
      .mark(mark),
      .cancel(cancel)
  );

  // Turn the walk-cache answers of marked walks into misses
  // The walk caches are keyed without the stage-2 root, so once a walk is
  // marked they may hold entries of the context that replaced its own. The
  // registered mark is enough, as an answer taken in the marking cycle comes
  // from entries written before the descriptor.
  wire s1_owner_marked = |(s1_take & mark);
  wire s2_owner_marked = |(s2_take & mark);
  reg [S1R_W_TOTAL-1:0] s1_rsp_use;
  reg [S2R_W_TOTAL-1:0] s2_rsp_use;

  always @* begin
    s1_rsp_use = s1_rsp;
    s1_rsp_use[S1R_HIT_LSB] = s1_rsp[S1R_HIT_LSB] && !s1_owner_marked;
    s2_rsp_use = s2_rsp;
    s2_rsp_use[S2R_NHIT_LSB] = s2_rsp[S2R_NHIT_LSB] && !s2_owner_marked;
    s2_rsp_use[S2R_WHIT_LSB] = s2_rsp[S2R_WHIT_LSB] && !s2_owner_marked;
  end

  // Context data
  always @(posedge clk) begin
    for (ctx_dat = 0; ctx_dat < NUM_WALKERS; ctx_dat = ctx_dat + 1) begin
      // Take a new walk
      if (alloc_take[ctx_dat]) begin
        w_slice[ctx_dat] <= alloc_slice;
        w_mshr[ctx_dat] <= alloc_req[MREQ_MQID_LSB+:MSHR_ID_W];
        w_vpn[ctx_dat] <= alloc_req[MREQ_VPN_LSB+:PN_W];
        w_acc[ctx_dat] <= alloc_req[MREQ_ACC_LSB+:ACC_W];
        w_user[ctx_dat] <= alloc_req[MREQ_USER_LSB];
        w_core[ctx_dat] <= alloc_req[MREQ_CORE_LSB+:CORE_W];
        w_mode[ctx_dat] <= alloc_ctx[CTX_MODE_LSB+:MODE_W];
        w_vmid[ctx_dat] <= alloc_ctx[CTX_VMID_LSB+:VMID_W];
        w_tagid[ctx_dat] <= alloc_ctx[CTX_TAGID_LSB+:TAGID_W];
        w_s1root[ctx_dat] <= alloc_ctx[CTX_S1ROOT_LSB+:PN_W];
        w_s2root[ctx_dat] <= alloc_ctx[CTX_S2ROOT_LSB+:PN_W];
      end

      // Capture lookup and read responses
      if (s1_take[ctx_dat]) begin
        w_ev[ctx_dat]   <= EV_S1;
        w_data[ctx_dat] <= s1_rsp_use;
      end
      if (s2_take[ctx_dat]) begin
        w_ev[ctx_dat]   <= EV_S2;
        w_data[ctx_dat] <= {{(DATA_W - S2R_W_TOTAL) {1'b0}}, s2_rsp_use};
      end
      if (rd_take[ctx_dat]) begin
        w_ev[ctx_dat] <= EV_RD;
        w_data[ctx_dat] <= {{(DATA_W - DESC_W) {1'b0}}, rd_rsp_data};
        w_poison[ctx_dat] <= rd_rsp_poison;
      end

      // Write back the step
      if (step_take[ctx_dat]) begin
        w_rd_stage2[ctx_dat] <= nx_rd_stage2;
        w_rd_addr[ctx_dat] <= nx_rd_addr;
        w_glevel[ctx_dat] <= nx_glevel;
        w_gtbl_ipa[ctx_dat] <= nx_gtbl_ipa;
        w_gtbl_pa[ctx_dat] <= nx_gtbl_pa;
        w_accw[ctx_dat] <= nx_accw;
        w_accu[ctx_dat] <= nx_accu;
        w_accnx[ctx_dat] <= nx_accnx;
        w_sig[ctx_dat] <= nx_sig;
        w_s2blk[ctx_dat] <= nx_s2blk;
        w_s2tgt[ctx_dat] <= nx_s2tgt;
        w_s2ipa[ctx_dat] <= nx_s2ipa;
        w_s2level[ctx_dat] <= nx_s2level;
        w_rec[ctx_dat] <= nx_rec;
        w_ras_class[ctx_dat] <= nx_ras_class;
        w_ras_addr[ctx_dat] <= nx_ras_addr;
        if (nx_gleaf_we) begin
          w_gleaf_level[ctx_dat] <= nx_gleaf_level;
          w_gleaf_size[ctx_dat] <= nx_gleaf_size;
          w_gleaf_w[ctx_dat] <= nx_gleaf_w;
          w_gleaf_x[ctx_dat] <= nx_gleaf_x;
          w_gleaf_u[ctx_dat] <= nx_gleaf_u;
          w_gleaf_mt[ctx_dat] <= nx_gleaf_mt;
          w_gleaf_g[ctx_dat] <= nx_gleaf_g;
          w_gleaf_d[ctx_dat] <= nx_gleaf_d;
        end
        if (gd_we) begin
          w_gd_addr[ctx_dat][gd_idx*PA_W+:PA_W] <= gd_addr;
          w_gd_val[ctx_dat][gd_idx*DESC_W+:DESC_W] <= gd_val;
          w_gt_ipa[ctx_dat][gd_idx*PN_W+:PN_W] <= gd_tipa;
        end
        if (s2r_we) begin
          w_s2r_perm[ctx_dat][s2r_idx*3+:3] <= s2r_perm;
          w_s2r_size[ctx_dat][s2r_idx*SIZE_W+:SIZE_W] <= s2r_size;
          w_s2r_known[ctx_dat][s2r_idx] <= s2r_known;
          w_s2r_ipa[ctx_dat][s2r_idx*PN_W+:PN_W] <= s2r_ipa;
          w_s2r_ppn[ctx_dat][s2r_idx*PN_W+:PN_W] <= s2r_ppn;
          w_s2r_mt[ctx_dat][s2r_idx*MT_W+:MT_W] <= s2r_mt;
        end
        if (af_we) begin
          w_af_addr[ctx_dat][af_idx*PA_W+:PA_W] <= af_addr;
          w_af_val[ctx_dat][af_idx*DESC_W+:DESC_W] <= af_val;
        end
        if (s2wcf_we) begin
          w_s2wcf_level[ctx_dat][s2wcf_idx*2+:2] <= s2wcf_level;
          w_s2wcf_pa[ctx_dat][s2wcf_idx*PN_W+:PN_W] <= s2wcf_pa;
        end
        if (s1f_we) w_s1f_data[ctx_dat] <= s1f_data;
      end

      // Record the update in flight
      if (ad_grant_take[ctx_dat]) w_ad_addr[ctx_dat] <= ad_item_addr;

      // Build error records
      if (ad_rsp_take[ctx_dat]) begin
        w_ras_addr[ctx_dat] <= w_ad_addr[ctx_dat];
        case (ad_rsp_status)
          AD_ST_RETRY: begin
            w_rec[ctx_dat] <= walk_error(CAUSE_RETRY);
            w_ras_class[ctx_dat] <= RAS_UPDATE;
          end
          AD_ST_NO_EXCL: begin
            w_rec[ctx_dat] <= walk_error(CAUSE_NO_EXCL);
            w_ras_class[ctx_dat] <= RAS_UPDATE;
          end
          AD_ST_POISON: begin
            w_rec[ctx_dat] <= walk_error(CAUSE_BUS_ERROR);
            w_ras_class[ctx_dat] <= RAS_POISON;
          end
          default: ;
        endcase
      end
      if (tmo_take[ctx_dat]) begin
        w_rec[ctx_dat] <= walk_error(CAUSE_TIMEOUT);
        w_ras_class[ctx_dat] <= RAS_TIMEOUT;
        w_ras_addr[ctx_dat] <= {w_vpn[ctx_dat], {PAGE_SHIFT{1'b0}}};
      end
    end
  end

  // Lookup, read and update payloads
  reg [S1K_W-1:0] s1lk_key_q;
  reg [VMID_W-1:0] s2lk_vmid_q;
  reg [PN_W-1:0] s2lk_ipa_q;
  reg [PA_W-1:0] rd_addr_q;
  reg [PA_W-1:0] ad_addr_q;
  reg [DESC_W-1:0] ad_expect_q;
  reg [DESC_W-1:0] ad_set_q;
  reg ad_host_q;

  always @(posedge clk) begin
    s1lk_key_q[S1F_MODE_LSB+:MODE_W] <= w_mode[s1lk_sel];
    s1lk_key_q[S1F_VMID_LSB+:VMID_W] <= w_vmid[s1lk_sel];
    s1lk_key_q[S1F_TAGID_LSB+:TAGID_W] <= w_tagid[s1lk_sel];
    s1lk_key_q[S1F_ROOT_LSB+:PN_W] <= w_s1root[s1lk_sel];
    s1lk_key_q[S1F_VPN_LSB+:PN_W] <= w_vpn[s1lk_sel];
    s2lk_vmid_q <= w_vmid[s2lk_sel];
    s2lk_ipa_q <= w_s2ipa[s2lk_sel];
    if (rd_load) rd_addr_q <= w_rd_addr[rd_sel];
    if (ad_load) begin
      ad_addr_q   <= ad_item_addr;
      ad_expect_q <= ad_item_expect;
      ad_set_q    <= ad_item_set;
      ad_host_q   <= ad_item_host;
    end
  end

  assign s1_lk_key = s1lk_key_q;
  assign s2_lk_vmid = s2lk_vmid_q;
  assign s2_lk_ipa = s2lk_ipa_q;
  assign rd_addr = rd_addr_q;
  assign ad_addr = ad_addr_q;
  assign ad_expect = ad_expect_q;
  assign ad_set = ad_set_q;
  assign ad_host = ad_host_q;

  // Result, fill and epoch registers
  // An error can leave in the cycle of a descriptor that marks its walk, so
  // its result also takes the match of that cycle.
  pst_walk_out #(
      .NUM_SLICES(NUM_SLICES)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .done_valid(done_valid),
      .done_slice(w_slice[done_sel]),
      .done_mshr(w_mshr[done_sel]),
      .done_rec(w_rec[done_sel]),
      .done_mark(mark[done_sel] || mark_match[done_sel]),
      .done_cancel(cancel[done_sel]),
      .done_ras_valid(done_ras_valid),
      .done_ras_class(w_ras_class[done_sel]),
      .done_core(w_core[done_sel]),
      .done_ras_addr(w_ras_addr[done_sel]),
      .s1f_valid(s1f_valid),
      .s1f_mode(w_mode[s1f_sel]),
      .s1f_vmid(w_vmid[s1f_sel]),
      .s1f_tagid(w_tagid[s1f_sel]),
      .s1f_root(w_s1root[s1f_sel]),
      .s1f_vpn(w_vpn[s1f_sel]),
      .s1f_data(w_s1f_data[s1f_sel]),
      .s2wcf_valid(s2wcf_valid),
      .s2wcf_vmid(w_vmid[s2wcf_sel]),
      .s2wcf_ipa(w_s2r_ipa[s2wcf_sel][s2wcf_slot*PN_W+:PN_W]),
      .s2wcf_level(w_s2wcf_level[s2wcf_sel][s2wcf_slot*2+:2]),
      .s2wcf_pa(w_s2wcf_pa[s2wcf_sel][s2wcf_slot*PN_W+:PN_W]),
      .ntf_valid(ntf_valid),
      .ntf_vmid(w_vmid[ntf_sel]),
      .ntf_ipa(w_s2r_ipa[ntf_sel][ntf_slot*PN_W+:PN_W]),
      .ntf_ppn(w_s2r_ppn[ntf_sel][ntf_slot*PN_W+:PN_W]),
      .ntf_size(w_s2r_size[ntf_sel][ntf_slot*SIZE_W+:SIZE_W]),
      .ntf_perm(w_s2r_perm[ntf_sel][ntf_slot*3+:3]),
      .ntf_mt(w_s2r_mt[ntf_sel][ntf_slot*MT_W+:MT_W]),
      .sdn_bc_valid(sdn_bc_valid),
      .sdn_bc_epoch(sdn_bc_epoch),
      .sdn_bc_last(sdn_bc_last),
      .wrsp_valid(wrsp_valid),
      .wrsp_mshr(wrsp_mshr),
      .wrsp_rec(wrsp_rec),
      .cancel_count(cancel_count),
      .ras_valid(ras_valid),
      .ras_event(ras_event),
      .s1_fill_valid(s1_fill_valid),
      .s1_fill(s1_fill),
      .s1_fill_epoch(s1_fill_epoch),
      .s2wc_fill_valid(s2wc_fill_valid),
      .s2wc_fill(s2wc_fill),
      .s2wc_fill_epoch(s2wc_fill_epoch),
      .ntlb_fill_valid(ntlb_fill_valid),
      .ntlb_fill(ntlb_fill),
      .ntlb_fill_epoch(ntlb_fill_epoch),
      .inv_ack(inv_ack),
      .old_fill(old_fill)
  );

endmodule
