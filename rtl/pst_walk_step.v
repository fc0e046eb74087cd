// Walk step engine

module pst_walk_step (
    st_ev,
    st_data,
    st_poison,
    st_rd_stage2,
    st_rd_addr,
    st_mode,
    st_vpn,
    st_acc,
    st_user,
    st_s1root,
    st_s2root,
    st_nocache,
    st_glevel,
    st_gtbl_ipa,
    st_gtbl_pa,
    st_accw,
    st_accu,
    st_accnx,
    st_sig,
    st_s2blk,
    st_s2tgt,
    st_s2ipa,
    st_s2level,
    st_gleaf_level,
    st_gleaf_size,
    st_gleaf_w,
    st_gleaf_x,
    st_gleaf_u,
    st_gleaf_mt,
    st_gleaf_g,
    st_gleaf_d,
    st_ga_need,
    st_dneed,
    st_gt_ipa,
    st_s2r_w,
    st_s2r_known,
    st_s2r_size,
    nx_phase,
    nx_restart,
    nx_rd_stage2,
    nx_rd_addr,
    nx_glevel,
    nx_gtbl_ipa,
    nx_gtbl_pa,
    nx_accw,
    nx_accu,
    nx_accnx,
    nx_sig,
    nx_s2blk,
    nx_s2tgt,
    nx_s2ipa,
    nx_s2level,
    nx_gleaf_we,
    nx_gleaf_level,
    nx_gleaf_size,
    nx_gleaf_w,
    nx_gleaf_x,
    nx_gleaf_u,
    nx_gleaf_mt,
    nx_gleaf_g,
    nx_gleaf_d,
    gd_we,
    gd_idx,
    gd_addr,
    gd_val,
    gd_aneed,
    gd_tipa,
    dneed_we,
    dneed_val,
    s2r_we,
    s2r_idx,
    s2r_perm,
    s2r_size,
    s2r_known,
    s2r_fill,
    s2r_ipa,
    s2r_ppn,
    s2r_mt,
    af_we,
    af_idx,
    af_need,
    af_addr,
    af_val,
    s2wcf_we,
    s2wcf_idx,
    s2wcf_level,
    s2wcf_pa,
    s1f_we,
    s1f_data,
    nx_rec,
    nx_ras_valid,
    nx_ras_class,
    nx_ras_addr
);

  `include "pst_defs.vh"
  `include "pst_inv_match.vh"

  localparam PH_W = 4;
  localparam [PH_W-1:0] PH_S1LK = 4'd1;
  localparam [PH_W-1:0] PH_S2LK = 4'd3;
  localparam [PH_W-1:0] PH_RDREQ = 4'd5;
  localparam [PH_W-1:0] PH_ADREQ = 4'd9;
  localparam [PH_W-1:0] PH_DONE = 4'd11;
  localparam [1:0] EV_S1 = 2'd0;
  localparam [1:0] EV_S2 = 2'd1;
  localparam [1:0] EV_RD = 2'd2;
  localparam DATA_W = S1R_W_TOTAL;
  localparam [2:0] TGT_FINAL = 3'd4;

  input [1:0] st_ev;
  input [DATA_W-1:0] st_data;
  input st_poison;
  input st_rd_stage2;
  input [PA_W-1:0] st_rd_addr;
  input [MODE_W-1:0] st_mode;
  input [PN_W-1:0] st_vpn;
  input [ACC_W-1:0] st_acc;
  input st_user;
  input [PN_W-1:0] st_s1root;
  input [PN_W-1:0] st_s2root;
  input st_nocache;
  input [1:0] st_glevel;
  input [PN_W-1:0] st_gtbl_ipa;
  input [PN_W-1:0] st_gtbl_pa;
  input st_accw;
  input st_accu;
  input st_accnx;
  input [SIG_W-1:0] st_sig;
  input st_s2blk;
  input [2:0] st_s2tgt;
  input [PN_W-1:0] st_s2ipa;
  input [1:0] st_s2level;
  input [1:0] st_gleaf_level;
  input [SIZE_W-1:0] st_gleaf_size;
  input st_gleaf_w;
  input st_gleaf_x;
  input st_gleaf_u;
  input [MT_W-1:0] st_gleaf_mt;
  input st_gleaf_g;
  input st_gleaf_d;
  input [3:0] st_ga_need;
  input st_dneed;
  input [4*PN_W-1:0] st_gt_ipa;
  input [3:0] st_s2r_w;
  input [3:0] st_s2r_known;
  input [4*SIZE_W-1:0] st_s2r_size;
  output reg [PH_W-1:0] nx_phase;
  output reg nx_restart;
  output reg nx_rd_stage2;
  output reg [PA_W-1:0] nx_rd_addr;
  output reg [1:0] nx_glevel;
  output reg [PN_W-1:0] nx_gtbl_ipa;
  output reg [PN_W-1:0] nx_gtbl_pa;
  output reg nx_accw;
  output reg nx_accu;
  output reg nx_accnx;
  output reg [SIG_W-1:0] nx_sig;
  output reg nx_s2blk;
  output reg [2:0] nx_s2tgt;
  output reg [PN_W-1:0] nx_s2ipa;
  output reg [1:0] nx_s2level;
  output reg nx_gleaf_we;
  output reg [1:0] nx_gleaf_level;
  output reg [SIZE_W-1:0] nx_gleaf_size;
  output reg nx_gleaf_w;
  output reg nx_gleaf_x;
  output reg nx_gleaf_u;
  output reg [MT_W-1:0] nx_gleaf_mt;
  output reg nx_gleaf_g;
  output reg nx_gleaf_d;
  output reg gd_we;
  output reg [1:0] gd_idx;
  output reg [PA_W-1:0] gd_addr;
  output reg [DESC_W-1:0] gd_val;
  output reg gd_aneed;
  output reg [PN_W-1:0] gd_tipa;
  output reg dneed_we;
  output reg dneed_val;
  output reg s2r_we;
  output reg [2:0] s2r_idx;
  output reg [2:0] s2r_perm;
  output reg [SIZE_W-1:0] s2r_size;
  output reg s2r_known;
  output reg s2r_fill;
  output reg [PN_W-1:0] s2r_ipa;
  output reg [PN_W-1:0] s2r_ppn;
  output reg [MT_W-1:0] s2r_mt;
  output reg af_we;
  output reg [2:0] af_idx;
  output reg af_need;
  output reg [PA_W-1:0] af_addr;
  output reg [DESC_W-1:0] af_val;
  output reg s2wcf_we;
  output reg [2:0] s2wcf_idx;
  output reg [1:0] s2wcf_level;
  output reg [PN_W-1:0] s2wcf_pa;
  output reg s1f_we;
  output reg [S1R_W_TOTAL-1:0] s1f_data;
  output reg [RREC_W-1:0] nx_rec;
  output reg nx_ras_valid;
  output reg [RAS_CLASS_W-1:0] nx_ras_class;
  output reg [PA_W-1:0] nx_ras_addr;

  // Table index of a page at a level
  function automatic [LVL_BITS-1:0] step_idx;
    input [PN_W-1:0] page;
    input [1:0] level;
    begin
      case (level)
        2'd0: step_idx = page[35:27];
        2'd1: step_idx = page[26:18];
        2'd2: step_idx = page[17:9];
        default: step_idx = page[8:0];
      endcase
    end
  endfunction

  // Page-number bits below a page size
  function automatic [PN_W-1:0] step_mask;
    input [SIZE_W-1:0] size;
    begin
      case (size)
        SIZE_1G: step_mask = {{(PN_W - 18) {1'b0}}, {18{1'b1}}};
        SIZE_2M: step_mask = {{(PN_W - 9) {1'b0}}, {9{1'b1}}};
        default: step_mask = {PN_W{1'b0}};
      endcase
    end
  endfunction

  // Leaf level of a page size
  function automatic [1:0] step_size_level;
    input [SIZE_W-1:0] size;
    begin
      case (size)
        SIZE_1G: step_size_level = 2'd1;
        SIZE_2M: step_size_level = 2'd2;
        default: step_size_level = 2'd3;
      endcase
    end
  endfunction

  // Fault and error records
  function automatic [RREC_W-1:0] step_fault;
    input stage;
    input [1:0] level;
    input [CAUSE_W-1:0] cause;
    input table_flag;
    input [PA_W-1:0] ipa;
    begin
      step_fault = {RREC_W{1'b0}};
      step_fault[RREC_STATUS_LSB+:STATUS_W] = STATUS_FAULT;
      step_fault[RREC_FSTAGE_LSB] = stage;
      step_fault[RREC_FLEVEL_LSB+:2] = level;
      step_fault[RREC_FCAUSE_LSB+:CAUSE_W] = cause;
      step_fault[RREC_FTABLE_LSB] = table_flag;
      step_fault[RREC_FIPA_LSB+:PA_W] = ipa;
    end
  endfunction

  function automatic [RREC_W-1:0] step_error;
    input [CAUSE_W-1:0] cause;
    begin
      step_error = {RREC_W{1'b0}};
      step_error[RREC_STATUS_LSB+:STATUS_W] = STATUS_ERROR;
      step_error[RREC_FCAUSE_LSB+:CAUSE_W] = cause;
    end
  endfunction

  function automatic [RREC_W-1:0] step_ok;
    input [SIZE_W-1:0] size;
    input [SIZE_W-1:0] gsize;
    input is_global;
    input [PN_W-1:0] ppn;
    input [PERM_W-1:0] perm;
    input [MT_W-1:0] mt;
    input dirty;
    begin
      step_ok = {RREC_W{1'b0}};
      step_ok[RREC_STATUS_LSB+:STATUS_W] = STATUS_OK;
      step_ok[RREC_SIZE_LSB+:SIZE_W] = size;
      step_ok[RREC_GSIZE_LSB+:SIZE_W] = gsize;
      step_ok[RREC_GLOBAL_LSB] = is_global;
      step_ok[RREC_PPN_LSB+:PN_W] = ppn;
      step_ok[RREC_PERM_LSB+:PERM_W] = perm;
      step_ok[RREC_MT_LSB+:MT_W] = mt;
      step_ok[RREC_DIRTY_LSB] = dirty;
    end
  endfunction

  // Access decode
  wire step_nested = (st_mode == MODE_NESTED);
  wire step_host = (st_mode == MODE_HOST);
  wire step_store = (st_acc == ACC_STORE);
  wire step_fetch = (st_acc == ACC_FETCH);
  wire step_load = !step_store && !step_fetch;

  // Descriptor check
  wire [DESC_W-1:0] step_desc = st_data[DESC_W-1:0];
  wire [1:0] step_chk_level = st_rd_stage2 ? st_s2level : st_glevel;
  wire step_np;
  wire step_rsvd;
  wire step_table;
  wire step_leaf;
  wire [PN_W-1:0] step_page;
  wire [SIZE_W-1:0] step_size;
  wire step_r;
  wire step_w;
  wire step_x;
  wire step_u;
  wire step_g;
  wire [MT_W-1:0] step_mt;
  wire step_a;
  wire step_d;

  pst_walk_chk u_chk (
      .desc(step_desc),
      .level(step_chk_level),
      .host(st_rd_stage2 || step_host),
      .stage2(st_rd_stage2),
      .chk_np(step_np),
      .chk_rsvd(step_rsvd),
      .chk_table(step_table),
      .chk_leaf(step_leaf),
      .chk_page(step_page),
      .chk_size(step_size),
      .chk_r(step_r),
      .chk_w(step_w),
      .chk_x(step_x),
      .chk_u(step_u),
      .chk_g(step_g),
      .chk_mt(step_mt),
      .chk_a(step_a),
      .chk_d(step_d)
  );

  // S1WC response fields
  wire step_s1_hit = st_data[S1R_HIT_LSB];
  wire [1:0] step_s1_level = st_data[S1R_LEVEL_LSB+:2];
  wire [PN_W-1:0] step_s1_pa = st_data[S1R_PA_LSB+:PN_W];
  wire [PN_W-1:0] step_s1_ipa = st_data[S1R_IPA_LSB+:PN_W];
  wire [SIG_W-1:0] step_s1_sig = st_data[S1R_SIG_LSB+:SIG_W];
  wire step_s1_s2blk = st_data[S1R_S2BLK_LSB];
  wire step_s1_w = st_data[S1R_W_LSB];
  wire step_s1_u = st_data[S1R_U_LSB];
  wire step_s1_nx = st_data[S1R_NX_LSB];
  wire [2:0] step_s1_s2perm = st_data[S1R_S2PERM_LSB+:3];
  wire step_s1_use = step_s1_hit && !st_nocache && (step_s1_level != 2'd3) &&
      (!step_nested || step_s1_s2perm[PERM_R]);
  wire [1:0] step_s1_next = step_s1_level + 2'd1;

  // Stage-2 lookup response fields
  wire step_n_hit = st_data[S2R_NHIT_LSB];
  wire [PN_W-1:0] step_n_ppn = st_data[S2R_NPPN_LSB+:PN_W];
  wire [SIZE_W-1:0] step_n_size = st_data[S2R_NSIZE_LSB+:SIZE_W];
  wire [2:0] step_n_perm = st_data[S2R_NPERM_LSB+:3];
  wire [MT_W-1:0] step_n_mt = st_data[S2R_NMT_LSB+:MT_W];
  wire step_w_hit = st_data[S2R_WHIT_LSB] && (st_data[S2R_WLEVEL_LSB+:2] != 2'd3);
  wire [1:0] step_w_next = st_data[S2R_WLEVEL_LSB+:2] + 2'd1;
  wire [PN_W-1:0] step_w_pa = st_data[S2R_WPA_LSB+:PN_W];

  // Stage-2 result of this step, from the NTLB or from a leaf read
  wire step_s2_done = (st_ev == EV_S2 && step_n_hit) ||
      (st_ev == EV_RD && !st_poison && st_rd_stage2 && step_leaf);
  wire [PN_W-1:0] step_r_ppn = (st_ev == EV_S2) ? step_n_ppn : step_page;
  wire [SIZE_W-1:0] step_r_size = (st_ev == EV_S2) ? step_n_size : step_size;
  wire [2:0] step_r_perm = (st_ev == EV_S2) ? step_n_perm : {step_x, step_w, step_r};
  wire [MT_W-1:0] step_r_mt = (st_ev == EV_S2) ? step_n_mt : step_mt;
  wire [PN_W-1:0] step_r_pa4k = (step_r_ppn & ~step_mask(
      step_r_size
  )) | (st_s2ipa & step_mask(
      step_r_size
  ));
  wire [1:0] step_r_level = step_size_level(step_r_size);

  // Guest descriptor IPAs for stage-2 fault records
  wire [1:0] step_tgt_level = st_s2tgt[1:0];
  wire [PA_W-1:0] step_tgt_desc_ipa = {st_s2ipa, step_idx(st_vpn, step_tgt_level), 3'b000};
  wire [PA_W-1:0] step_s2_fault_ipa = (st_s2tgt == TGT_FINAL) ? {st_s2ipa, 12'd0} :
      step_tgt_desc_ipa;

  // Stage-1 leaf permissions
  wire step_l_w = step_host ? step_w : (st_accw && step_w);
  wire step_l_u = step_host ? step_u : (st_accu && step_u);
  wire step_l_x = step_host ? step_x : !(st_accnx || !step_x);
  wire step_l_r = step_host ? step_r : 1'b1;
  wire [PN_W-1:0] step_l_ipa4k = step_page | (st_vpn & step_mask(step_size));

  // Update permission check, root down
  reg step_up_fail;
  reg step_up_known;
  reg [1:0] step_up_level;
  reg [SIZE_W-1:0] step_up_size;
  integer lvl;

  always @* begin
    step_up_fail  = 1'b0;
    step_up_known = 1'b0;
    step_up_level = 2'd0;
    step_up_size  = SIZE_4K;
    for (lvl = 3; lvl >= 0; lvl = lvl - 1) begin
      if ((st_ga_need[lvl] || (st_dneed && st_gleaf_level == lvl[1:0])) && !st_s2r_w[lvl]) begin
        step_up_fail  = 1'b1;
        step_up_known = st_s2r_known[lvl];
        step_up_level = lvl[1:0];
        step_up_size  = st_s2r_size[lvl*SIZE_W+:SIZE_W];
      end
    end
  end

  wire [PN_W-1:0] step_up_tipa = st_gt_ipa[step_up_level*PN_W+:PN_W];

  // Combined entry of a nested walk
  wire [SIZE_W-1:0] step_c_size = (st_gleaf_size < step_r_size) ? st_gleaf_size : step_r_size;
  wire [PN_W-1:0] step_c_ppn = step_r_pa4k & ~step_mask(step_c_size);
  wire [PERM_W-1:0] step_c_perm = {
    st_gleaf_u,
    st_gleaf_x && step_r_perm[PERM_X],
    st_gleaf_w && step_r_perm[PERM_W_BIT],
    step_r_perm[PERM_R]
  };
  wire [MT_W-1:0] step_c_mt = (st_gleaf_mt < step_r_mt) ? st_gleaf_mt : step_r_mt;

  // Step
  always @* begin
    nx_phase = PH_DONE;
    nx_restart = 1'b0;
    nx_rd_stage2 = st_rd_stage2;
    nx_rd_addr = st_rd_addr;
    nx_glevel = st_glevel;
    nx_gtbl_ipa = st_gtbl_ipa;
    nx_gtbl_pa = st_gtbl_pa;
    nx_accw = st_accw;
    nx_accu = st_accu;
    nx_accnx = st_accnx;
    nx_sig = st_sig;
    nx_s2blk = st_s2blk;
    nx_s2tgt = st_s2tgt;
    nx_s2ipa = st_s2ipa;
    nx_s2level = st_s2level;
    nx_gleaf_we = 1'b0;
    nx_gleaf_level = st_glevel;
    nx_gleaf_size = step_size;
    nx_gleaf_w = step_l_w;
    nx_gleaf_x = step_l_x;
    nx_gleaf_u = step_l_u;
    nx_gleaf_mt = step_mt;
    nx_gleaf_g = step_g;
    nx_gleaf_d = step_d;
    gd_we = 1'b0;
    gd_idx = st_glevel;
    gd_addr = st_rd_addr;
    gd_val = step_desc;
    gd_aneed = !step_a;
    gd_tipa = st_gtbl_ipa;
    dneed_we = 1'b0;
    dneed_val = step_store && !step_d;
    s2r_we = 1'b0;
    s2r_idx = st_s2tgt;
    s2r_perm = step_r_perm;
    s2r_size = step_r_size;
    s2r_known = 1'b1;
    s2r_fill = (st_ev == EV_RD);
    s2r_ipa = st_s2ipa & ~step_mask(step_r_size);
    s2r_ppn = step_r_ppn & ~step_mask(step_r_size);
    s2r_mt = step_r_mt;
    af_we = 1'b0;
    af_idx = st_s2tgt;
    af_need = !step_a;
    af_addr = st_rd_addr;
    af_val = step_desc;
    s2wcf_we = 1'b0;
    s2wcf_idx = st_s2tgt;
    s2wcf_level = st_s2level;
    s2wcf_pa = step_page;
    s1f_we = 1'b0;
    s1f_data = {S1R_W_TOTAL{1'b0}};
    s1f_data[S1R_HIT_LSB] = 1'b1;
    nx_rec = {RREC_W{1'b0}};
    nx_ras_valid = 1'b0;
    nx_ras_class = RAS_POISON;
    nx_ras_addr = st_rd_addr;

    case (st_ev)
      // Deepest cached guest level
      EV_S1: begin
        if (step_s1_use) begin
          nx_glevel = step_s1_next;
          nx_gtbl_pa = step_s1_pa;
          nx_gtbl_ipa = step_s1_ipa;
          nx_accw = step_s1_w;
          nx_accu = step_s1_u;
          nx_accnx = step_s1_nx;
          nx_sig = step_s1_sig;
          nx_s2blk = step_s1_s2blk;
          s2r_we = step_nested;
          s2r_idx = {1'b0, step_s1_next};
          s2r_perm = step_s1_s2perm;
          s2r_size = SIZE_4K;
          s2r_known = 1'b0;
          s2r_fill = 1'b0;
          nx_rd_stage2 = 1'b0;
          nx_rd_addr = {step_s1_pa, step_idx(st_vpn, step_s1_next), 3'b000};
          nx_phase = PH_RDREQ;
        end else begin
          nx_glevel = 2'd0;
          nx_gtbl_ipa = st_s1root;
          nx_gtbl_pa = st_s1root;
          nx_accw = 1'b1;
          nx_accu = 1'b1;
          nx_accnx = 1'b0;
          nx_sig = {SIG_W{1'b0}};
          nx_s2blk = 1'b0;
          nx_s2tgt = 3'd0;
          nx_s2ipa = st_s1root;
          nx_rd_stage2 = 1'b0;
          nx_rd_addr = {st_s1root, step_idx(st_vpn, 2'd0), 3'b000};
          nx_phase = step_nested ? PH_S2LK : PH_RDREQ;
        end
      end

      // Stage-2 lookup of an IPA page
      EV_S2: begin
        if (!step_n_hit) begin
          nx_rd_stage2 = 1'b1;
          nx_phase = PH_RDREQ;
          if (step_w_hit) begin
            nx_s2level = step_w_next;
            nx_rd_addr = {step_w_pa, step_idx(st_s2ipa, step_w_next), 3'b000};
          end else begin
            nx_s2level = 2'd0;
            nx_rd_addr = {st_s2root, step_idx(st_s2ipa, 2'd0), 3'b000};
          end
        end
      end

      // Descriptor read
      default: begin
        if (st_poison) begin
          nx_rec = step_error(CAUSE_BUS_ERROR);
          nx_ras_valid = 1'b1;
        end else if (st_rd_stage2) begin
          if (step_np || step_rsvd) begin
            nx_rec = step_fault(
              STAGE_2,
              st_s2level,
              step_np ? CAUSE_NOT_PRESENT : CAUSE_RESERVED,
              st_s2tgt != TGT_FINAL,
              step_s2_fault_ipa
            );
          end else if (step_table) begin
            s2wcf_we   = 1'b1;
            nx_s2level = st_s2level + 2'd1;
            nx_rd_addr = {step_page, step_idx(st_s2ipa, st_s2level + 2'd1), 3'b000};
            nx_phase   = PH_RDREQ;
          end else begin
            af_we = 1'b1;
          end
        end else if (step_np || step_rsvd) begin
          nx_rec = step_fault(STAGE_1, st_glevel, step_np ? CAUSE_NOT_PRESENT : CAUSE_RESERVED,
                              1'b0, {PA_W{1'b0}});
        end else if (step_table) begin
          gd_we = !step_host;
          nx_accw = st_accw && step_w;
          nx_accu = st_accu && step_u;
          nx_accnx = st_accnx || !step_x;
          nx_glevel = st_glevel + 2'd1;
          nx_gtbl_ipa = step_page;
          if (step_nested) begin
            nx_s2tgt = {1'b0, st_glevel + 2'd1};
            nx_s2ipa = step_page;
            nx_phase = PH_S2LK;
          end else begin
            nx_gtbl_pa = step_page;
            s1f_we = 1'b1;
            s1f_data[S1R_LEVEL_LSB+:2] = st_glevel;
            s1f_data[S1R_PA_LSB+:PN_W] = step_page;
            s1f_data[S1R_IPA_LSB+:PN_W] = step_page;
            s1f_data[S1R_W_LSB] = nx_accw;
            s1f_data[S1R_U_LSB] = nx_accu;
            s1f_data[S1R_NX_LSB] = nx_accnx;
            s1f_data[S1R_S2PERM_LSB+:3] = 3'b111;
            nx_rd_addr = {step_page, step_idx(st_vpn, st_glevel + 2'd1), 3'b000};
            nx_phase = PH_RDREQ;
          end
        end else if (st_user && !step_l_u) begin
          nx_rec = step_fault(STAGE_1, st_glevel, CAUSE_PERM_USER, 1'b0, {PA_W{1'b0}});
        end else if (step_store && !step_l_w) begin
          nx_rec = step_fault(STAGE_1, st_glevel, CAUSE_PERM_WRITE, 1'b0, {PA_W{1'b0}});
        end else if (step_fetch && !step_l_x) begin
          nx_rec = step_fault(STAGE_1, st_glevel, CAUSE_PERM_EXEC, 1'b0, {PA_W{1'b0}});
        end else if (step_load && !step_l_r) begin
          nx_rec = step_fault(STAGE_1, st_glevel, CAUSE_PERM_READ, 1'b0, {PA_W{1'b0}});
        end else begin
          nx_gleaf_we = 1'b1;
          if (step_host) begin
            af_we = 1'b1;
            af_idx = TGT_FINAL;
            nx_rec = step_ok(
              step_size,
              step_size,
              step_g,
              step_page,
              {
                step_l_u, step_l_x, step_l_w, step_l_r
              },
              step_mt,
              step_l_w
            );
            nx_phase = PH_ADREQ;
          end else begin
            gd_we = 1'b1;
            dneed_we = 1'b1;
            if (step_nested) begin
              nx_s2tgt = TGT_FINAL;
              nx_s2ipa = step_l_ipa4k;
              nx_phase = PH_S2LK;
            end else begin
              nx_rec = step_ok(
                step_size,
                step_size,
                step_g,
                step_page,
                {
                  step_l_u, step_l_x, step_l_w, 1'b1
                },
                step_mt,
                step_d || step_store
              );
              nx_phase = PH_ADREQ;
            end
          end
        end
      end
    endcase

    // Finish a stage-2 translation
    if (step_s2_done) begin
      s2r_we   = 1'b1;
      nx_phase = PH_DONE;
      if (st_s2tgt != TGT_FINAL) begin
        if (!step_r_perm[PERM_R]) begin
          nx_rec = step_fault(STAGE_2, step_r_level, CAUSE_PERM_READ, 1'b1, step_tgt_desc_ipa);
        end else begin
          nx_gtbl_pa = step_r_pa4k;
          nx_sig = st_sig | ({{(SIG_W - 1) {1'b0}}, 1'b1} << pst_sig_index(st_s2ipa));
          nx_s2blk = st_s2blk || (step_r_size != SIZE_4K);
          s1f_we = (step_tgt_level != 2'd0);
          s1f_data[S1R_LEVEL_LSB+:2] = step_tgt_level - 2'd1;
          s1f_data[S1R_PA_LSB+:PN_W] = step_r_pa4k;
          s1f_data[S1R_IPA_LSB+:PN_W] = st_s2ipa;
          s1f_data[S1R_SIG_LSB+:SIG_W] = nx_sig;
          s1f_data[S1R_S2BLK_LSB] = nx_s2blk;
          s1f_data[S1R_W_LSB] = st_accw;
          s1f_data[S1R_U_LSB] = st_accu;
          s1f_data[S1R_NX_LSB] = st_accnx;
          s1f_data[S1R_S2PERM_LSB+:3] = step_r_perm;
          nx_rd_stage2 = 1'b0;
          nx_rd_addr = {step_r_pa4k, step_idx(st_vpn, step_tgt_level), 3'b000};
          nx_phase = PH_RDREQ;
        end
      end else if (step_store && !step_r_perm[PERM_W_BIT]) begin
        nx_rec = step_fault(STAGE_2, step_r_level, CAUSE_PERM_WRITE, 1'b0, step_s2_fault_ipa);
      end else if (step_fetch && !step_r_perm[PERM_X]) begin
        nx_rec = step_fault(STAGE_2, step_r_level, CAUSE_PERM_EXEC, 1'b0, step_s2_fault_ipa);
      end else if (step_load && !step_r_perm[PERM_R]) begin
        nx_rec = step_fault(STAGE_2, step_r_level, CAUSE_PERM_READ, 1'b0, step_s2_fault_ipa);
      end else if (step_up_fail && step_up_known) begin
        nx_rec = step_fault(
          STAGE_2,
          step_size_level(
            step_up_size
          ),
          CAUSE_PERM_WRITE,
          1'b1,
          {
            step_up_tipa, step_idx(st_vpn, step_up_level), 3'b000
          }
        );
      end else if (step_up_fail) begin
        // The S1WC does not keep the stage-2 level of a table page, so walk again
        // without it to build an exact fault record.
        nx_restart = 1'b1;
        nx_phase   = PH_S1LK;
      end else begin
        nx_rec = step_ok(
          step_c_size,
          st_gleaf_size,
          st_gleaf_g,
          step_c_ppn,
          step_c_perm,
          step_c_mt,
          st_gleaf_d || step_store
        );
        nx_phase = PH_ADREQ;
      end
    end
  end

endmodule
