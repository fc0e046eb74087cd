// L1 TLB

module pst_l1tlb (
    clk,
    rst_n,
    core_id,
    csr_ctx,
    lk_req_valid,
    lk_req_ready,
    lk_req_id,
    lk_req_va,
    lk_req_acc,
    lk_req_user,
    lk_rsp_valid,
    lk_rsp_id,
    lk_rsp_status,
    lk_rsp_pa,
    lk_rsp_size,
    lk_rsp_memtype,
    lk_rsp_perm,
    lk_rsp_fault_stage,
    lk_rsp_fault_level,
    lk_rsp_fault_cause,
    lk_rsp_fault_table,
    lk_rsp_fault_gva,
    lk_rsp_fault_ipa,
    flush_valid,
    flush_ports,
    mq_orphan,
    mreq_valid,
    mreq_ready,
    mreq,
    notice_valid,
    notice_mqid,
    fill_valid,
    fill_mqid,
    fill_rec,
    sdn_bc_valid,
    sdn_bc_desc,
    sdn_bc_epoch,
    sdn_bc_first,
    sdn_bc_last,
    sdn_bc_single,
    inv_ack,
    old_fill,
    ras_valid,
    ras_event,
    ras_count
);
  parameter ENTRIES = 32;
  parameter NUM_PORTS = 1;
  parameter IS_ITLB = 1;
  `include "pst_defs.vh"
  // Coverage functions ignore the descriptor fields that their type does not use.
  /* verilator lint_off UNUSEDSIGNAL */
  `include "pst_inv_match.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  localparam MQ_N = 8;
  localparam KEY_W = CTX_W + PN_W;
  localparam NP = NUM_PORTS;

  // Array tag and data layouts, as in pst_l1_array
  localparam T_MODE_LSB = 0;
  localparam T_VMID_LSB = T_MODE_LSB + MODE_W;
  localparam T_TAGID_LSB = T_VMID_LSB + VMID_W;
  localparam T_ROOT_LSB = T_TAGID_LSB + TAGID_W;
  localparam T_GLOBAL = T_ROOT_LSB + PN_W;
  localparam T_VPN_LSB = T_GLOBAL + 1;
  localparam TAG_W = T_VPN_LSB + PN_W;
  localparam D_PPN_LSB = 0;
  localparam D_SIZE_LSB = D_PPN_LSB + PN_W;
  localparam D_GSIZE_LSB = D_SIZE_LSB + SIZE_W;
  localparam D_PERM_LSB = D_GSIZE_LSB + SIZE_W;
  localparam D_MT_LSB = D_PERM_LSB + PERM_W;
  localparam D_DIRTY = D_MT_LSB + MT_W;
  localparam DATA_W = D_DIRTY + 1;

  input clk;
  input rst_n;
  input [CORE_W-1:0] core_id;
  input [CTX_W-1:0] csr_ctx;
  input [NP-1:0] lk_req_valid;
  output [NP-1:0] lk_req_ready;
  input [NP*LK_ID_W-1:0] lk_req_id;
  input [NP*VA_W-1:0] lk_req_va;
  input [NP*ACC_W-1:0] lk_req_acc;
  input [NP-1:0] lk_req_user;
  output [NP-1:0] lk_rsp_valid;
  output [NP*LK_ID_W-1:0] lk_rsp_id;
  output [NP*STATUS_W-1:0] lk_rsp_status;
  output [NP*PA_W-1:0] lk_rsp_pa;
  output [NP*SIZE_W-1:0] lk_rsp_size;
  output [NP*MT_W-1:0] lk_rsp_memtype;
  output [NP*PERM_W-1:0] lk_rsp_perm;
  output [NP-1:0] lk_rsp_fault_stage;
  output [NP*2-1:0] lk_rsp_fault_level;
  output [NP*CAUSE_W-1:0] lk_rsp_fault_cause;
  output [NP-1:0] lk_rsp_fault_table;
  output [NP*VA_W-1:0] lk_rsp_fault_gva;
  output [NP*PA_W-1:0] lk_rsp_fault_ipa;
  input flush_valid;
  input [NP-1:0] flush_ports;
  output [MQ_ENTRIES-1:0] mq_orphan;
  output mreq_valid;
  input mreq_ready;
  output [MREQ_W-1:0] mreq;
  input notice_valid;
  input [MQ_ID_W-1:0] notice_mqid;
  input fill_valid;
  input [MQ_ID_W-1:0] fill_mqid;
  input [RREC_W-1:0] fill_rec;
  input sdn_bc_valid;
  input [INVD_W-1:0] sdn_bc_desc;
  input [EPOCH_W-1:0] sdn_bc_epoch;
  input sdn_bc_first;
  input sdn_bc_last;
  input sdn_bc_single;
  output inv_ack;
  output old_fill;
  output ras_valid;
  output [RASE_W-1:0] ras_event;
  output [RAS_NUM_W-1:0] ras_count;

  // Stage-2 registers
  reg [NP-1:0] l1_valid_s2;
  reg [NP-1:0] l1_replay_s2;
  reg [NP*LK_ID_W-1:0] l1_id_s2;
  reg [NP*VA_W-1:0] l1_va_s2;
  reg [NP*ACC_W-1:0] l1_acc_s2;
  reg [NP-1:0] l1_user_s2;
  reg [NP*CTX_W-1:0] l1_ctx_s2;
  reg [NP*ENTRIES-1:0] l1_hitvec_s2;
  reg [NP*ENTRIES-1:0] l1_okvec_s2;
  reg [NP*MQ_N-1:0] l1_mqvec_s2;
  reg [NP*MQ_N-1:0] l1_mqsame_s2;
  reg [NP-1:0] l1_own_s2;
  reg [NP*NP-1:0] l1_peer_s2;
  reg [NP*NP-1:0] l1_prev_s2;

  // Miss-queue entry each stage-2 request ended in, for the next cycle
  reg [NP-1:0] l1_fwd_valid_q;
  reg [NP*MQ_ID_W-1:0] l1_fwd_idx_q;

  // Fill key captured at the notice
  reg l1_fk_valid_q;
  reg [MQ_ID_W-1:0] l1_fk_idx_q;
  reg [KEY_W-1:0] l1_fk_key_q;
  reg [ACC_W-1:0] l1_fk_acc_q;
  reg l1_fk_user_q;
  reg l1_fk_wait_q;

  // Shootdown state
  reg [EPOCH_W-1:0] l1_epoch_q;
  reg l1_last_single_q;
  reg [INVD_W-1:0] l1_last_desc_q;
  reg l1_ack_q;

  // Error address
  reg [VA_W-1:0] l1_chk_addr;

  // Stage-1 request
  reg [NP-1:0] l1_valid_s1;
  reg [NP*LK_ID_W-1:0] l1_id_s1;
  reg [NP*VA_W-1:0] l1_va_s1;
  reg [NP*ACC_W-1:0] l1_acc_s1;
  reg [NP-1:0] l1_user_s1;
  reg [NP-1:0] l1_own_s1;
  reg [NP-1:0] l1_mark_s1;
  reg [NP*CTX_W-1:0] l1_ctx_s1;
  reg [NP*PN_W-1:0] l1_vpn_s1;
  reg [NP*KEY_W-1:0] l1_key_s1;
  reg [NP*NP-1:0] l1_peer_s1;
  reg [NP*NP-1:0] l1_prev_s1;
  reg [NP-1:0] l1_ready;
  reg [NP-1:0] l1_block;

  wire [NP*ENTRIES-1:0] l1_hitvec_s1;
  wire [NP*ENTRIES-1:0] l1_okvec_s1;
  wire [ENTRIES-1:0] l1_chk_vec;
  wire [NP*MQ_N-1:0] l1_mqvec_s1;
  wire [NP*MQ_N-1:0] l1_mqsame_s1;
  wire [NP-1:0] l1_hit_s2;
  wire [NP-1:0] l1_kill_s2;
  wire [NP-1:0] l1_multi_s2;
  wire [NP*DATA_W-1:0] l1_data_s2;
  wire [MQ_N-1:0] l1_mq_busy;
  wire l1_mq_free_any;
  wire [KEY_W-1:0] l1_sel_key;
  wire [ACC_W-1:0] l1_sel_acc;
  wire l1_sel_user;
  wire l1_sel_wait;
  wire [4:0] l1_rp_count;
  wire [NP-1:0] l1_rp_sel;
  wire [NP*LK_ID_W-1:0] l1_rp_id;
  wire [NP*VA_W-1:0] l1_rp_va;
  wire [NP*ACC_W-1:0] l1_rp_acc;
  wire [NP-1:0] l1_rp_user;
  wire [NP*CTX_W-1:0] l1_rp_ctx;
  wire [NP-1:0] l1_rp_own;
  wire [NP-1:0] l1_rp_mark;
  wire [NP-1:0] l1_s2_mark;
  wire [MQ_N-1:0] l1_mq_mark;
  wire l1_fill_mark;
  wire [MQ_N*KEY_W-1:0] l1_mq_keys;
  wire [CTX_W-1:0] l1_out_ctx;
  wire [NP*L1_SLOTS*CTX_W-1:0] l1_sl_ctx;
  wire [NP-1:0] l1_ans_pend;
  wire [NP-1:0] l1_slot_notice;
  wire [NP-1:0] l1_slot_room;
  wire [NP*MQ_N-1:0] l1_wait_on;
  wire [MQ_N-1:0] l1_mq_orph;
  wire [NP-1:0] l1_flush_kill = {NP{flush_valid}} & flush_ports;

  // Stage-2 decisions
  reg [NP-1:0] l1_alloc_s2;
  reg [NP*MQ_ID_W-1:0] l1_alloc_idx_s2;
  reg [NP*MQ_ID_W-1:0] l1_free_idx;
  reg [NP-1:0] l1_free_ok;
  reg [NP-1:0] l1_spare;
  reg [MQ_N-1:0] l1_free_left;
  reg l1_tgt_found;
  reg l1_tgt_new;
  reg [MQ_ID_W-1:0] l1_tgt;
  reg [NP*KEY_W-1:0] l1_key_s2;
  reg [NP-1:0] l1_to_replay_s2;
  reg [NP-1:0] l1_to_wait_s2;
  reg [NP*MQ_ID_W-1:0] l1_wait_idx_s2;
  reg [NP*MQ_N-1:0] l1_mqvec_live_s2;
  reg [NP*MQ_N-1:0] l1_mqsame_live_s2;
  reg [MQ_N-1:0] l1_flush_live;

  // Fill decisions
  reg l1_fill_act;
  reg l1_fill_ok;
  reg l1_fill_epoch_ok;
  reg l1_fill_accept;
  reg l1_fill_drop;
  reg l1_fill_frees;
  reg [TAG_W-1:0] l1_fill_tag;
  reg [DATA_W-1:0] l1_fill_data;
  reg [NP-1:0] l1_notice_block;
  reg l1_fill_kill_q;

  // Descriptor of the last cycle, for the slot marks
  reg l1_mk_valid_q;
  reg [INVD_W-1:0] l1_mk_desc_q;

  // Mark compares
  reg [NP*L1_SLOTS-1:0] l1_sl_match;
  reg [NP-1:0] l1_s2_match;
  reg [MQ_N-1:0] l1_mq_match;
  reg [NP-1:0] l1_alloc_match;
  reg l1_out_match;

  wire [EPOCH_W-1:0] fill_epoch = fill_rec[RREC_EPOCH_LSB+:EPOCH_W];
  wire [STATUS_W-1:0] fill_status = fill_rec[RREC_STATUS_LSB+:STATUS_W];
  wire fill_global = fill_rec[RREC_GLOBAL_LSB];
  wire [SIZE_W-1:0] fill_gsize = fill_rec[RREC_GSIZE_LSB+:SIZE_W];
  /* verilator lint_off UNUSEDSIGNAL */
  // The stage-2 root is part of the merge key only
  wire [CTX_W-1:0] fk_ctx = l1_fk_key_q[PN_W+:CTX_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PN_W-1:0] fk_vpn = l1_fk_key_q[0+:PN_W];


  // Entry array
  pst_l1_array #(
      .ENTRIES  (ENTRIES),
      .NUM_PORTS(NP)
  ) u_array (
      .clk(clk),
      .rst_n(rst_n),
      .s1_valid(l1_valid_s1),
      .s1_vpn(l1_vpn_s1),
      .s1_ctx(l1_ctx_s1),
      .s1_acc(l1_acc_s1),
      .s1_user(l1_user_s1),
      .s1_hit_vec(l1_hitvec_s1),
      .s1_ok_vec(l1_okvec_s1),
      .s2_valid(l1_valid_s2),
      .s2_hit_vec(l1_hitvec_s2),
      .s2_ok_vec(l1_okvec_s2),
      .s2_hit(l1_hit_s2),
      .s2_kill(l1_kill_s2),
      .s2_multi(l1_multi_s2),
      .s2_data(l1_data_s2),
      .chk_vec(l1_chk_vec),
      .inv_valid(sdn_bc_valid),
      .inv_desc(sdn_bc_desc),
      .fill_we(l1_fill_accept),
      .fill_tag(l1_fill_tag),
      .fill_data(l1_fill_data),
      .fill_undo(l1_fill_kill_q)
  );

  // Miss queue
  pst_l1_missq #(
      .NUM_PORTS(NP)
  ) u_missq (
      .clk(clk),
      .rst_n(rst_n),
      .core_id(core_id),
      .s1_key(l1_key_s1),
      .s1_acc(l1_acc_s1),
      .s1_user(l1_user_s1),
      .s1_mark(l1_mark_s1),
      .s1_match(l1_mqvec_s1),
      .s1_same(l1_mqsame_s1),
      .busy(l1_mq_busy),
      .mark(l1_mq_mark),
      .free_any(l1_mq_free_any),
      .alloc_valid(l1_alloc_s2),
      .alloc_idx(l1_alloc_idx_s2),
      .alloc_key(l1_key_s2),
      .alloc_acc(l1_acc_s2),
      .alloc_user(l1_user_s2),
      .wait_valid(l1_to_wait_s2),
      .wait_idx(l1_wait_idx_s2),
      .wait_mark(l1_s2_mark),
      .keys(l1_mq_keys),
      .out_ctx(l1_out_ctx),
      .ent_match(l1_mq_match),
      .alloc_match(l1_alloc_match),
      .out_match(l1_out_match),
      .sel_idx(notice_mqid),
      .sel_key(l1_sel_key),
      .sel_acc(l1_sel_acc),
      .sel_user(l1_sel_user),
      .sel_wait(l1_sel_wait),
      .done_valid(l1_fill_act),
      .done_idx(l1_fk_idx_q),
      .done_resend(l1_fill_drop),
      .done_mark(l1_fill_mark),
      .flush_valid(flush_valid),
      .flush_live(l1_flush_live),
      .orphan(l1_mq_orph),
      .mq_orphan(mq_orphan),
      .mreq_valid(mreq_valid),
      .mreq_ready(mreq_ready),
      .mreq(mreq)
  );

  // Pending slots and responses
  pst_l1_slots #(
      .NUM_PORTS(NP)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .notice_valid(notice_valid),
      .notice_mqid(notice_mqid),
      .fill_rec(fill_rec),
      .fill_frees(l1_fill_frees),
      .fill_idx(l1_fk_idx_q),
      .fill_acc(l1_fk_acc_q),
      .fill_user(l1_fk_user_q),
      .fill_kill(l1_fill_kill_q),
      .flush_kill(l1_flush_kill),
      .wait_on(l1_wait_on),
      .sl_ctx(l1_sl_ctx),
      .sl_match(l1_sl_match),
      .s2_match(l1_s2_match),
      .mq_free_any(l1_mq_free_any),
      .rp_count(l1_rp_count),
      .rp_sel(l1_rp_sel),
      .rp_id(l1_rp_id),
      .rp_va(l1_rp_va),
      .rp_acc(l1_rp_acc),
      .rp_user(l1_rp_user),
      .rp_ctx(l1_rp_ctx),
      .rp_own(l1_rp_own),
      .rp_mark(l1_rp_mark),
      .ans_pend(l1_ans_pend),
      .notice_wait(l1_slot_notice),
      .room(l1_slot_room),
      .s2_valid(l1_valid_s2),
      .s2_replay(l1_replay_s2),
      .s2_id(l1_id_s2),
      .s2_va(l1_va_s2),
      .s2_acc(l1_acc_s2),
      .s2_user(l1_user_s2),
      .s2_ctx(l1_ctx_s2),
      .s2_hit(l1_hit_s2),
      .s2_kill(l1_kill_s2),
      .s2_data(l1_data_s2),
      .s2_to_wait(l1_to_wait_s2),
      .s2_to_replay(l1_to_replay_s2),
      .s2_wait_idx(l1_wait_idx_s2),
      .s2_mark(l1_s2_mark),
      .lk_rsp_valid(lk_rsp_valid),
      .lk_rsp_id(lk_rsp_id),
      .lk_rsp_status(lk_rsp_status),
      .lk_rsp_pa(lk_rsp_pa),
      .lk_rsp_size(lk_rsp_size),
      .lk_rsp_memtype(lk_rsp_memtype),
      .lk_rsp_perm(lk_rsp_perm),
      .lk_rsp_fault_stage(lk_rsp_fault_stage),
      .lk_rsp_fault_level(lk_rsp_fault_level),
      .lk_rsp_fault_cause(lk_rsp_fault_cause),
      .lk_rsp_fault_table(lk_rsp_fault_table),
      .lk_rsp_fault_gva(lk_rsp_fault_gva),
      .lk_rsp_fault_ipa(lk_rsp_fault_ipa)
  );

  always @* begin : b_key_s2
    integer p;
    for (p = 0; p < NP; p = p + 1) begin
      l1_key_s2[p*KEY_W+:KEY_W] = {l1_ctx_s2[p*CTX_W+:CTX_W], l1_va_s2[p*VA_W+PAGE_SHIFT+:PN_W]};
    end
  end

  // Fill checks
  // A translation is written only when the epoch rule passes, the result is
  // not answer-only and its entry is unmarked. One that fails the epoch rule
  // is asked again by its entry, which keeps its mark. A descriptor in the
  // fill cycle is judged against the fill in the next cycle, so it stays off
  // the answer path (see b_fill_kill).
  always @* begin : b_fill_check
    l1_fill_act = fill_valid && l1_fk_valid_q && (fill_mqid == l1_fk_idx_q) && l1_fk_wait_q;
    l1_fill_ok = (fill_status == STATUS_OK);
    l1_fill_epoch_ok = pst_epoch_accept(
      fill_epoch,
      l1_epoch_q,
      l1_last_single_q,
      pst_inv_covers_tlb(
        l1_last_desc_q,
        fk_ctx[CTX_MODE_LSB+:MODE_W],
        fk_ctx[CTX_VMID_LSB+:VMID_W],
        fk_ctx[CTX_TAGID_LSB+:TAGID_W],
        fill_global,
        fk_vpn,
        fill_gsize)
    );
    l1_fill_accept = l1_fill_act && l1_fill_ok && l1_fill_epoch_ok && !fill_rec[RREC_AO_LSB] &&
        !l1_fill_mark;
    l1_fill_drop = l1_fill_act && l1_fill_ok && !l1_fill_epoch_ok;
    l1_fill_frees = l1_fill_act && !l1_fill_drop;

    l1_fill_tag = {TAG_W{1'b0}};
    l1_fill_tag[T_MODE_LSB+:MODE_W] = fk_ctx[CTX_MODE_LSB+:MODE_W];
    l1_fill_tag[T_VMID_LSB+:VMID_W] = fk_ctx[CTX_VMID_LSB+:VMID_W];
    l1_fill_tag[T_TAGID_LSB+:TAGID_W] = fk_ctx[CTX_TAGID_LSB+:TAGID_W];
    l1_fill_tag[T_ROOT_LSB+:PN_W] = fk_ctx[CTX_S1ROOT_LSB+:PN_W];
    l1_fill_tag[T_GLOBAL] = fill_global;
    l1_fill_tag[T_VPN_LSB+:PN_W] = fk_vpn;
    l1_fill_data = {DATA_W{1'b0}};
    l1_fill_data[D_PPN_LSB+:PN_W] = fill_rec[RREC_PPN_LSB+:PN_W];
    l1_fill_data[D_SIZE_LSB+:SIZE_W] = fill_rec[RREC_SIZE_LSB+:SIZE_W];
    l1_fill_data[D_GSIZE_LSB+:SIZE_W] = fill_gsize;
    l1_fill_data[D_PERM_LSB+:PERM_W] = fill_rec[RREC_PERM_LSB+:PERM_W];
    l1_fill_data[D_MT_LSB+:MT_W] = fill_rec[RREC_MT_LSB+:MT_W];
    l1_fill_data[D_DIRTY] = fill_rec[RREC_DIRTY_LSB];

  end

  // Judge the fill against a descriptor of its own cycle
  // The verdict is registered and applied in the next cycle: the array
  // removes the entry and the slots take back the fill's answers, so the
  // waiters replay and ask again. Neither the entry nor an answer from it is
  // ever seen, so inv_ack still follows bc_last by one cycle. A descriptor
  // that marks the fill's context kills it too, because its entry is marked
  // only from the next cycle.
  always @(posedge clk or negedge rst_n) begin : b_fill_kill
    if (!rst_n) l1_fill_kill_q <= 1'b0;
    else
      l1_fill_kill_q <= l1_fill_accept && sdn_bc_valid && (pst_inv_covers_tlb(
          sdn_bc_desc,
          fk_ctx[CTX_MODE_LSB+:MODE_W],
          fk_ctx[CTX_VMID_LSB+:VMID_W],
          fk_ctx[CTX_TAGID_LSB+:TAGID_W],
          fill_global,
          fk_vpn,
          fill_gsize
      ) || pst_inv_marks_ctx(
          sdn_bc_desc, fk_ctx
      ));
  end

  // Register the descriptor for the slot compare
  always @(posedge clk or negedge rst_n) begin : b_mk_desc
    if (!rst_n) begin
      l1_mk_valid_q <= 1'b0;
      l1_mk_desc_q  <= {INVD_W{1'b0}};
    end else begin
      l1_mk_valid_q <= sdn_bc_valid;
      l1_mk_desc_q  <= sdn_bc_desc;
    end
  end

  // Compare descriptors for the answer-only mark
  // The slots and stage 2 compare last cycle's descriptor, which keeps the
  // compare off the hit path. The miss queue compares the descriptor of the
  // current cycle with its entries, the entries being allocated and the
  // request on mreq.
  always @* begin : b_mark_match
    integer s;
    integer p;
    integer i;
    for (s = 0; s < NP * L1_SLOTS; s = s + 1) begin
      l1_sl_match[s] = l1_mk_valid_q && pst_inv_marks_ctx(l1_mk_desc_q, l1_sl_ctx[s*CTX_W+:CTX_W]);
    end
    for (p = 0; p < NP; p = p + 1) begin
      l1_s2_match[p] = l1_mk_valid_q && pst_inv_marks_ctx(l1_mk_desc_q, l1_ctx_s2[p*CTX_W+:CTX_W]);
      l1_alloc_match[p] = sdn_bc_valid && pst_inv_marks_ctx(sdn_bc_desc, l1_ctx_s2[p*CTX_W+:CTX_W]);
    end
    for (i = 0; i < MQ_N; i = i + 1) begin
      l1_mq_match[i] = sdn_bc_valid &&
          pst_inv_marks_ctx(sdn_bc_desc, l1_mq_keys[i*KEY_W+PN_W+:CTX_W]);
    end
    l1_out_match = sdn_bc_valid && pst_inv_marks_ctx(sdn_bc_desc, l1_out_ctx);
  end

  // Stage 1, the acceptance cycle
  // A parked request replays through stage 1 in a cycle where its port
  // takes no new request, with the context it was accepted with.
  always @* begin : b_ready
    integer p;
    integer q;
    integer k;
    l1_notice_block = {NP{1'b0}};
    l1_block = {NP{1'b0}};
    l1_ready = {NP{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      l1_notice_block[p] = l1_slot_notice[p];
      for (k = 0; k < MQ_N; k = k + 1) begin
        if (notice_valid && l1_valid_s2[p] && l1_mqvec_live_s2[p*MQ_N+k] &&
            (k[MQ_ID_W-1:0] == notice_mqid))
          l1_notice_block[p] = 1'b1;
      end
      for (q = 0; q < NP; q = q + 1) begin
        if (notice_valid && l1_valid_s2[p] && l1_prev_s2[p*NP+q] && l1_fwd_valid_q[q] &&
            (l1_fwd_idx_q[q*MQ_ID_W+:MQ_ID_W] == notice_mqid))
          l1_notice_block[p] = 1'b1;
      end
      l1_block[p] = !rst_n || l1_ans_pend[p] || l1_notice_block[p];
      l1_ready[p] = !l1_block[p] && !l1_rp_sel[p] && l1_slot_room[p];
    end
  end

  assign lk_req_ready = l1_ready;

  always @* begin : b_stage1
    integer p;
    integer q;
    for (p = 0; p < NP; p = p + 1) begin
      if (l1_rp_sel[p]) begin
        l1_valid_s1[p] = 1'b1;
        l1_id_s1[p*LK_ID_W+:LK_ID_W] = l1_rp_id[p*LK_ID_W+:LK_ID_W];
        l1_va_s1[p*VA_W+:VA_W] = l1_rp_va[p*VA_W+:VA_W];
        l1_acc_s1[p*ACC_W+:ACC_W] = l1_rp_acc[p*ACC_W+:ACC_W];
        l1_user_s1[p] = l1_rp_user[p];
        l1_ctx_s1[p*CTX_W+:CTX_W] = l1_rp_ctx[p*CTX_W+:CTX_W];
        l1_own_s1[p] = l1_rp_own[p];
        l1_mark_s1[p] = l1_rp_mark[p];
      end else begin
        l1_valid_s1[p] = lk_req_valid[p] && l1_ready[p];
        l1_id_s1[p*LK_ID_W+:LK_ID_W] = lk_req_id[p*LK_ID_W+:LK_ID_W];
        l1_va_s1[p*VA_W+:VA_W] = lk_req_va[p*VA_W+:VA_W];
        l1_acc_s1[p*ACC_W+:ACC_W] = (IS_ITLB != 0) ? ACC_FETCH : lk_req_acc[p*ACC_W+:ACC_W];
        l1_user_s1[p] = lk_req_user[p];
        l1_ctx_s1[p*CTX_W+:CTX_W] = csr_ctx;
        l1_own_s1[p] = 1'b0;
        l1_mark_s1[p] = 1'b0;
      end
      l1_vpn_s1[p*PN_W+:PN_W]   = l1_va_s1[p*VA_W+PAGE_SHIFT+:PN_W];
      l1_key_s1[p*KEY_W+:KEY_W] = {l1_ctx_s1[p*CTX_W+:CTX_W], l1_vpn_s1[p*PN_W+:PN_W]};
    end
    l1_peer_s1 = {NP * NP{1'b0}};
    l1_prev_s1 = {NP * NP{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      for (q = 0; q < NP; q = q + 1) begin
        if (q < p) l1_peer_s1[p*NP+q] = (l1_key_s1[p*KEY_W+:KEY_W] == l1_key_s1[q*KEY_W+:KEY_W]);
        l1_prev_s1[p*NP+q] = l1_valid_s2[q] &&
            (l1_key_s1[p*KEY_W+:KEY_W] == l1_key_s2[q*KEY_W+:KEY_W]);
      end
    end
  end

  // List the free miss-queue entries, lowest first
  // A new miss may take the n-th free entry of a cycle only while more are
  // free than slots wait to replay, so the rest are kept for the replays.
  always @* begin : b_free_list
    integer n;
    integer k;
    integer free_count;
    free_count = 0;
    for (k = 0; k < MQ_N; k = k + 1) begin
      if (!l1_mq_busy[k]) free_count = free_count + 1;
    end
    for (n = 0; n < NP; n = n + 1) begin
      l1_spare[n] = (free_count > {{(32 - 5) {1'b0}}, l1_rp_count} + n);
    end
    l1_free_left = ~l1_mq_busy;
    l1_free_idx  = {NP * MQ_ID_W{1'b0}};
    l1_free_ok   = {NP{1'b0}};
    for (n = 0; n < NP; n = n + 1) begin
      for (k = MQ_N - 1; k >= 0; k = k - 1) begin
        if (l1_free_left[k]) begin
          l1_free_ok[n] = 1'b1;
          l1_free_idx[n*MQ_ID_W+:MQ_ID_W] = k[MQ_ID_W-1:0];
        end
      end
      if (l1_free_ok[n]) l1_free_left[l1_free_idx[n*MQ_ID_W+:MQ_ID_W]] = 1'b0;
    end
  end

  // Drop orphaned entries from the stage-1 merge compares
  // A compare made in the flush cycle can name an entry that the flush
  // orphans, so stage 2 takes the orphan flags again.
  always @* begin : b_mq_live
    integer p;
    for (p = 0; p < NP; p = p + 1) begin
      l1_mqvec_live_s2[p*MQ_N+:MQ_N]  = l1_mqvec_s2[p*MQ_N+:MQ_N] & ~l1_mq_orph;
      l1_mqsame_live_s2[p*MQ_N+:MQ_N] = l1_mqsame_s2[p*MQ_N+:MQ_N] & ~l1_mq_orph;
    end
  end

  // Find the entries that keep a live waiter through a flush
  // Waiting slots and stage-2 joins of unflushed ports count. A stage-2
  // request of a flushed port still allocates or joins, but is no waiter.
  always @* begin : b_flush_live
    integer p;
    integer e;
    l1_flush_live = {MQ_N{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      for (e = 0; e < MQ_N; e = e + 1) begin
        if (!l1_flush_kill[p] &&
            (l1_wait_on[p*MQ_N+e] ||
             (l1_to_wait_s2[p] && (l1_wait_idx_s2[p*MQ_ID_W+:MQ_ID_W] == e[MQ_ID_W-1:0]))))
          l1_flush_live[e] = 1'b1;
      end
    end
  end

  // Stage 2, hit and miss routing
  // A miss whose entry was freed since stage 1, or is freed by a fill now,
  // replays instead of joining, because that fill may just have been written.
  // A new miss that finds no spare entry may still join one and otherwise
  // replays, so a freed entry goes to the oldest replay first.
  always @* begin : b_stage2
    integer p;
    integer q;
    integer k;
    integer taken;
    taken = 0;
    l1_alloc_s2 = {NP{1'b0}};
    l1_alloc_idx_s2 = {NP * MQ_ID_W{1'b0}};
    l1_to_replay_s2 = {NP{1'b0}};
    l1_to_wait_s2 = {NP{1'b0}};
    l1_wait_idx_s2 = {NP * MQ_ID_W{1'b0}};
    l1_tgt_found = 1'b0;
    l1_tgt_new = 1'b0;
    l1_tgt = {MQ_ID_W{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      // Find the entry this miss merges into
      // A request that already failed against a fill of another access
      // type or privilege joins only an entry of its own, so it needs at
      // most one more L2 request. It may then share a page with another
      // entry. An unmarked request never joins a marked entry.
      l1_tgt_found = 1'b0;
      l1_tgt_new = 1'b0;
      l1_tgt = {MQ_ID_W{1'b0}};
      for (k = 0; k < MQ_N; k = k + 1) begin
        if (l1_own_s2[p] ? l1_mqsame_live_s2[p*MQ_N+k] : l1_mqvec_live_s2[p*MQ_N+k]) begin
          l1_tgt_found = 1'b1;
          l1_tgt = k[MQ_ID_W-1:0];
        end
      end
      for (q = 0; q < NP; q = q + 1) begin
        if (!l1_own_s2[p] && l1_prev_s2[p*NP+q] && l1_fwd_valid_q[q] &&
            (l1_s2_mark[p] || !l1_mq_mark[l1_fwd_idx_q[q*MQ_ID_W+:MQ_ID_W]])) begin
          l1_tgt_found = 1'b1;
          l1_tgt = l1_fwd_idx_q[q*MQ_ID_W+:MQ_ID_W];
        end
        if (!l1_own_s2[p] && (q < p) && l1_peer_s2[p*NP+q] && l1_alloc_s2[q] &&
            (l1_s2_mark[p] || !l1_s2_mark[q])) begin
          l1_tgt_found = 1'b1;
          l1_tgt_new = 1'b1;
          l1_tgt = l1_alloc_idx_s2[q*MQ_ID_W+:MQ_ID_W];
        end
      end

      if (l1_valid_s2[p] && !l1_hit_s2[p]) begin
        if (l1_tgt_found) begin
          l1_wait_idx_s2[p*MQ_ID_W+:MQ_ID_W] = l1_tgt;
          if (l1_tgt_new) l1_to_wait_s2[p] = 1'b1;
          else if (!l1_mq_busy[l1_tgt]) l1_to_replay_s2[p] = 1'b1;
          else if (l1_fill_frees && (l1_tgt == l1_fk_idx_q)) l1_to_replay_s2[p] = 1'b1;
          else l1_to_wait_s2[p] = 1'b1;
        end else if (l1_free_ok[taken] && (l1_replay_s2[p] || l1_spare[taken])) begin
          l1_alloc_s2[p] = 1'b1;
          l1_alloc_idx_s2[p*MQ_ID_W+:MQ_ID_W] = l1_free_idx[taken*MQ_ID_W+:MQ_ID_W];
          l1_to_wait_s2[p] = 1'b1;
          l1_wait_idx_s2[p*MQ_ID_W+:MQ_ID_W] = l1_free_idx[taken*MQ_ID_W+:MQ_ID_W];
          taken = taken + 1;
        end else l1_to_replay_s2[p] = 1'b1;
      end
    end
  end

  // Advance stage 1 into stage 2
  always @(posedge clk or negedge rst_n) begin : b_s2_ctrl
    if (!rst_n) begin
      l1_valid_s2 <= {NP{1'b0}};
      l1_replay_s2 <= {NP{1'b0}};
      l1_own_s2 <= {NP{1'b0}};
      l1_fwd_valid_q <= {NP{1'b0}};
    end else begin
      // Drop a replay of a flushed port, but never a new lookup
      l1_valid_s2 <= l1_valid_s1 & ~(l1_rp_sel & l1_flush_kill);
      l1_replay_s2 <= l1_rp_sel & ~l1_flush_kill;
      l1_own_s2 <= l1_own_s1 & l1_rp_sel;
      l1_fwd_valid_q <= l1_to_wait_s2 & ~l1_flush_kill;
    end
  end

  always @(posedge clk) begin : b_s2_data
    l1_id_s2 <= l1_id_s1;
    l1_va_s2 <= l1_va_s1;
    l1_acc_s2 <= l1_acc_s1;
    l1_user_s2 <= l1_user_s1;
    l1_ctx_s2 <= l1_ctx_s1;
    l1_hitvec_s2 <= l1_hitvec_s1;
    l1_okvec_s2 <= l1_okvec_s1;
    l1_mqvec_s2 <= l1_mqvec_s1;
    l1_mqsame_s2 <= l1_mqsame_s1;
    l1_peer_s2 <= l1_peer_s1;
    l1_prev_s2 <= l1_prev_s1;
    l1_fwd_idx_q <= l1_wait_idx_s2;
  end

  // Capture the fill key at the notice
  always @(posedge clk or negedge rst_n) begin : b_fk_ctrl
    if (!rst_n) begin
      l1_fk_valid_q <= 1'b0;
      l1_fk_wait_q  <= 1'b0;
    end else begin
      l1_fk_valid_q <= notice_valid;
      l1_fk_wait_q  <= l1_sel_wait;
    end
  end

  always @(posedge clk) begin : b_fk_data
    l1_fk_idx_q  <= notice_mqid;
    l1_fk_key_q  <= l1_sel_key;
    l1_fk_acc_q  <= l1_sel_acc;
    l1_fk_user_q <= l1_sel_user;
  end

  // Track the shootdown epoch and the last batch
  always @(posedge clk or negedge rst_n) begin : b_sdn
    if (!rst_n) begin
      l1_epoch_q <= {EPOCH_W{1'b0}};
      l1_last_single_q <= 1'b0;
      l1_last_desc_q <= {INVD_W{1'b0}};
      l1_ack_q <= 1'b0;
    end else begin
      if (sdn_bc_valid && sdn_bc_first) begin
        l1_epoch_q <= sdn_bc_epoch;
        l1_last_single_q <= sdn_bc_single;
        l1_last_desc_q <= sdn_bc_desc;
      end
      l1_ack_q <= sdn_bc_valid && sdn_bc_last;
    end
  end

  // The clear of the last descriptor is in the array by the next cycle, and
  // stage 2 drops any hit on an entry cleared since its read, so the
  // acknowledgment follows bc_last by one cycle.
  assign inv_ack  = l1_ack_q;

  // Fills are written into the array in the cycle they arrive, so no fill
  // older than the current epoch is ever held here.
  assign old_fill = 1'b0;

  // Count corrupt entries
  // A multi-hit names its own lookup, otherwise the lowest port in stage 1
  // gives the address.
  always @* begin : b_chk_addr
    integer p;
    l1_chk_addr = {VA_W{1'b0}};
    for (p = NP - 1; p >= 0; p = p - 1) begin
      if (l1_valid_s1[p]) l1_chk_addr = l1_va_s1[p*VA_W+:VA_W];
    end
    for (p = NP - 1; p >= 0; p = p - 1) begin
      if (l1_multi_s2[p]) l1_chk_addr = l1_va_s2[p*VA_W+:VA_W];
    end
  end

  pst_l1_errcnt #(
      .ENTRIES(ENTRIES)
  ) u_errcnt (
      .clk(clk),
      .rst_n(rst_n),
      .core_id(core_id),
      .found_vec(l1_chk_vec),
      .found_addr(l1_chk_addr),
      .ras_valid(ras_valid),
      .ras_event(ras_event),
      .ras_count(ras_count)
  );

endmodule
