// Walker exactly-once and answer-bound proof harness

module pst_walk_formal (
    clk,
    rst_n,
    wreq_valid,
    wreq_free,
    s1_rsp_free,
    s2_rsp_free,
    rd_ready,
    rd_rsp_valid,
    rd_rsp_ctx,
    rd_rsp_free,
    rd_rsp_poison,
    ad_ready,
    ad_rsp_valid,
    ad_rsp_ctx,
    ad_rsp_status,
    sdn_bc_valid,
    sdn_bc_free,
    sdn_bc_epoch,
    sdn_bc_first,
    sdn_bc_last,
    sdn_bc_single,
    wcancel_free,
    watch_pick
);

  parameter NUM_SLICES = 1;
  parameter CHECK = 0;

  localparam NUM_WALKERS = 2;
  localparam NUM_IDS = 8;
  localparam BATCH_MAX = 2;

  `include "pst_defs.vh"
  `include "pst_inv_match.vh"

  // Property selection
  localparam CHECK_OWNED = 0;
  localparam CHECK_ONCE = 1;
  localparam CHECK_BOUND = 2;
  localparam CHECK_REACH = 3;
  localparam CHECK_FILL = 4;
  localparam CHECK_CANCEL = 5;

  // Walk limit and answer bounds of the specification
  // A limit of 16 lets a walk read descriptors and make updates before it
  // expires. At 4 every walk would expire before its first read.
  localparam [CSR_TIMEOUT_W-1:0] TIMEOUT = 20'd16;
  localparam T_END = 8 * NUM_WALKERS + 32;
  localparam WALK_BOUND = TIMEOUT + T_END;
  localparam STALE_BOUND = 2 * WALK_BOUND;
  localparam LEFT_W = 8;
  localparam CANCEL_BOUND = 13;

  // Free bits of the cut inputs
  localparam REQ_FREE_W = 14;
  localparam DESC_FREE_W = 16;
  localparam S1_FREE_W = 10;
  localparam S2_FREE_W = 10;
  localparam INV_FREE_W = 8;

  input clk;
  input rst_n;
  input [NUM_SLICES-1:0] wreq_valid;
  input [NUM_SLICES*REQ_FREE_W-1:0] wreq_free;
  input [S1_FREE_W-1:0] s1_rsp_free;
  input [S2_FREE_W-1:0] s2_rsp_free;
  input rd_ready;
  input rd_rsp_valid;
  input [WCTX_W-1:0] rd_rsp_ctx;
  input [DESC_FREE_W-1:0] rd_rsp_free;
  input rd_rsp_poison;
  input ad_ready;
  input ad_rsp_valid;
  input [WCTX_W-1:0] ad_rsp_ctx;
  input [AD_ST_W-1:0] ad_rsp_status;
  input sdn_bc_valid;
  input [INV_FREE_W-1:0] sdn_bc_free;
  input [EPOCH_W-1:0] sdn_bc_epoch;
  input sdn_bc_first;
  input sdn_bc_last;
  input sdn_bc_single;
  input [NUM_SLICES*2-1:0] wcancel_free;
  input watch_pick;

  // Place the free bits of a request in the fields that steer a walk
  function automatic [WREQ_W-1:0] pst_cut_request;
    input [REQ_FREE_W-1:0] free;
    begin
      pst_cut_request = {WREQ_W{1'b0}};
      pst_cut_request[MREQ_MQID_LSB] = free[0];
      pst_cut_request[MREQ_VPN_LSB] = free[1];
      pst_cut_request[MREQ_VPN_LSB+18] = free[2];
      pst_cut_request[MREQ_ACC_LSB+:ACC_W] = free[3+:2];
      pst_cut_request[MREQ_USER_LSB] = free[5];
      pst_cut_request[MREQ_CORE_LSB] = free[6];
      pst_cut_request[MREQ_CTX_LSB+CTX_MODE_LSB+:MODE_W] = free[7+:2];
      pst_cut_request[MREQ_CTX_LSB+CTX_VMID_LSB] = free[9];
      pst_cut_request[MREQ_CTX_LSB+CTX_TAGID_LSB] = free[10];
      pst_cut_request[MREQ_CTX_LSB+CTX_S1ROOT_LSB] = free[11];
      pst_cut_request[MREQ_CTX_LSB+CTX_S2ROOT_LSB] = free[12];
      pst_cut_request[MREQ_MARK_LSB] = free[13];
    end
  endfunction

  // Spread the other free bits over the fields that steer a walk
  reg [NUM_SLICES*WREQ_W-1:0] wreq;
  reg [DESC_W-1:0] rd_rsp_data;
  reg [S1R_W_TOTAL-1:0] s1_rsp;
  reg [S2R_W_TOTAL-1:0] s2_rsp;
  reg [INVD_W-1:0] sdn_bc_desc;
  reg [NUM_SLICES*MSHR_SLOTS-1:0] wcancel;
  integer cut_i;

  always @(*) begin
    for (cut_i = 0; cut_i < NUM_SLICES; cut_i = cut_i + 1) begin
      wreq[cut_i*WREQ_W+:WREQ_W] = pst_cut_request(wreq_free[cut_i*REQ_FREE_W+:REQ_FREE_W]);
    end

    rd_rsp_data = {DESC_W{1'b0}};
    rd_rsp_data[11:0] = rd_rsp_free[11:0];
    rd_rsp_data[13] = rd_rsp_free[12];
    rd_rsp_data[21] = rd_rsp_free[13];
    rd_rsp_data[48] = rd_rsp_free[14];
    rd_rsp_data[63] = rd_rsp_free[15];

    s1_rsp = {S1R_W_TOTAL{1'b0}};
    s1_rsp[S1R_HIT_LSB] = s1_rsp_free[0];
    s1_rsp[S1R_LEVEL_LSB+:2] = s1_rsp_free[1+:2];
    s1_rsp[S1R_S2BLK_LSB] = s1_rsp_free[3];
    s1_rsp[S1R_W_LSB] = s1_rsp_free[4];
    s1_rsp[S1R_U_LSB] = s1_rsp_free[5];
    s1_rsp[S1R_NX_LSB] = s1_rsp_free[6];
    s1_rsp[S1R_S2PERM_LSB+:3] = s1_rsp_free[7+:3];

    s2_rsp = {S2R_W_TOTAL{1'b0}};
    s2_rsp[S2R_NHIT_LSB] = s2_rsp_free[0];
    s2_rsp[S2R_NSIZE_LSB+:SIZE_W] = s2_rsp_free[1+:2];
    s2_rsp[S2R_NPERM_LSB+:3] = s2_rsp_free[3+:3];
    s2_rsp[S2R_NMT_LSB] = s2_rsp_free[6];
    s2_rsp[S2R_WHIT_LSB] = s2_rsp_free[7];
    s2_rsp[S2R_WLEVEL_LSB+:2] = s2_rsp_free[8+:2];

    sdn_bc_desc = {INVD_W{1'b0}};
    sdn_bc_desc[INVD_TYPE_LSB+:INV_TYPE_W] = sdn_bc_free[0+:4];
    sdn_bc_desc[INVD_PAGE_LSB] = sdn_bc_free[4];
    sdn_bc_desc[INVD_PAGE_LSB+18] = sdn_bc_free[5];
    sdn_bc_desc[INVD_TAGID_LSB] = sdn_bc_free[6];
    sdn_bc_desc[INVD_VMID_LSB] = sdn_bc_free[7];

    wcancel = {(NUM_SLICES * MSHR_SLOTS) {1'b0}};
    for (cut_i = 0; cut_i < NUM_SLICES; cut_i = cut_i + 1) begin
      wcancel[cut_i*MSHR_SLOTS+:2] = wcancel_free[cut_i*2+:2];
    end
  end

  wire [NUM_SLICES-1:0] wreq_ready;
  wire [NUM_SLICES-1:0] wrsp_valid;
  wire [MSHR_ID_W-1:0] wrsp_mshr;
  wire [RREC_W-1:0] wrsp_rec;
  wire s1_lk_valid;
  wire [S1K_W-1:0] s1_lk_key;
  wire s2_lk_valid;
  wire [VMID_W-1:0] s2_lk_vmid;
  wire [PN_W-1:0] s2_lk_ipa;
  wire s1_fill_valid;
  wire [S1F_W-1:0] s1_fill;
  wire [EPOCH_W-1:0] s1_fill_epoch;
  wire s2wc_fill_valid;
  wire [S2F_W-1:0] s2wc_fill;
  wire [EPOCH_W-1:0] s2wc_fill_epoch;
  wire ntlb_fill_valid;
  wire [NTF_W-1:0] ntlb_fill;
  wire [EPOCH_W-1:0] ntlb_fill_epoch;
  wire rd_valid;
  wire [WCTX_W-1:0] rd_ctx;
  wire [PA_W-1:0] rd_addr;
  wire cancel_valid;
  wire [WCTX_W-1:0] cancel_ctx;
  wire ad_valid;
  wire [WCTX_W-1:0] ad_ctx;
  wire [PA_W-1:0] ad_addr;
  wire [DESC_W-1:0] ad_expect;
  wire [DESC_W-1:0] ad_set;
  wire ad_host;
  wire [NUM_WALKERS-1:0] stale;
  wire inv_ack;
  wire old_fill;
  wire ras_valid;
  wire [RASE_W-1:0] ras_event;
  wire cancel_count;

  pst_walk #(
      .NUM_SLICES (NUM_SLICES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .wreq_valid(wreq_valid),
      .wreq_ready(wreq_ready),
      .wreq(wreq),
      .wrsp_valid(wrsp_valid),
      .wrsp_mshr(wrsp_mshr),
      .wrsp_rec(wrsp_rec),
      .wcancel(wcancel),
      .cancel_count(cancel_count),
      .s1_lk_valid(s1_lk_valid),
      .s1_lk_key(s1_lk_key),
      .s1_rsp(s1_rsp),
      .s2_lk_valid(s2_lk_valid),
      .s2_lk_vmid(s2_lk_vmid),
      .s2_lk_ipa(s2_lk_ipa),
      .s2_rsp(s2_rsp),
      .s1_fill_valid(s1_fill_valid),
      .s1_fill(s1_fill),
      .s1_fill_epoch(s1_fill_epoch),
      .s2wc_fill_valid(s2wc_fill_valid),
      .s2wc_fill(s2wc_fill),
      .s2wc_fill_epoch(s2wc_fill_epoch),
      .ntlb_fill_valid(ntlb_fill_valid),
      .ntlb_fill(ntlb_fill),
      .ntlb_fill_epoch(ntlb_fill_epoch),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_ctx(rd_ctx),
      .rd_addr(rd_addr),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ctx(rd_rsp_ctx),
      .rd_rsp_data(rd_rsp_data),
      .rd_rsp_poison(rd_rsp_poison),
      .cancel_valid(cancel_valid),
      .cancel_ctx(cancel_ctx),
      .ad_valid(ad_valid),
      .ad_ready(ad_ready),
      .ad_ctx(ad_ctx),
      .ad_addr(ad_addr),
      .ad_expect(ad_expect),
      .ad_set(ad_set),
      .ad_host(ad_host),
      .ad_rsp_valid(ad_rsp_valid),
      .ad_rsp_ctx(ad_rsp_ctx),
      .ad_rsp_status(ad_rsp_status),
      .stale(stale),
      .sdn_bc_valid(sdn_bc_valid),
      .sdn_bc_desc(sdn_bc_desc),
      .sdn_bc_epoch(sdn_bc_epoch),
      .sdn_bc_first(sdn_bc_first),
      .sdn_bc_last(sdn_bc_last),
      .sdn_bc_single(sdn_bc_single),
      .inv_ack(inv_ack),
      .old_fill(old_fill),
      .csr_walk_timeout(TIMEOUT),
      .ras_valid(ras_valid),
      .ras_event(ras_event)
  );

  // Hold reset in the first cycle, then leave it free
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Track memory reads and updates per context
  reg [NUM_WALKERS-1:0] rd_out_q;
  reg [NUM_WALKERS-1:0] ad_out_q;
  reg [NUM_WALKERS-1:0] ad_stale_q;
  wire rd_take = rd_valid && rd_ready;
  wire ad_take = ad_valid && ad_ready;
  integer ctx_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_q   <= {NUM_WALKERS{1'b0}};
      ad_out_q   <= {NUM_WALKERS{1'b0}};
      ad_stale_q <= {NUM_WALKERS{1'b0}};
    end else begin
      for (ctx_i = 0; ctx_i < NUM_WALKERS; ctx_i = ctx_i + 1) begin
        if (rd_rsp_valid && rd_rsp_ctx == ctx_i) rd_out_q[ctx_i] <= 1'b0;
        if (rd_take && rd_ctx == ctx_i) rd_out_q[ctx_i] <= 1'b1;
        if (ad_rsp_valid && ad_rsp_ctx == ctx_i) ad_out_q[ctx_i] <= 1'b0;
        if (ad_take && ad_ctx == ctx_i) ad_out_q[ctx_i] <= 1'b1;
        if (ad_take && ad_ctx == ctx_i) ad_stale_q[ctx_i] <= stale[ctx_i];
        else if (ad_out_q[ctx_i] && stale[ctx_i]) ad_stale_q[ctx_i] <= 1'b1;
        if (cancel_valid && cancel_ctx == ctx_i) begin
          rd_out_q[ctx_i] <= 1'b0;
          ad_out_q[ctx_i] <= 1'b0;
        end
      end
    end
  end

  // Answer only an outstanding read or update, and abort only a stale pair
  always @(*) begin
    if (rst_n) begin
      assume (!rd_rsp_valid || (rd_rsp_ctx < NUM_WALKERS && rd_out_q[rd_rsp_ctx]));
      assume (!ad_rsp_valid || (ad_rsp_ctx < NUM_WALKERS && ad_out_q[ad_rsp_ctx]));
      assume (!ad_rsp_valid || ad_rsp_status <= AD_ST_ABORTED);
      assume (!(ad_rsp_valid && ad_rsp_status == AD_ST_ABORTED) ||
              ad_stale_q[ad_rsp_ctx] || stale[ad_rsp_ctx]);
    end
  end

  // Frame broadcasts as the shootdown unit does
  reg bc_open_q;
  reg ack_wait_q;
  reg [1:0] bc_count_q;
  reg [EPOCH_W-1:0] epoch_q;
  reg old_fill_q;
  reg old_fill_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_open_q <= 1'b0;
      ack_wait_q <= 1'b0;
      bc_count_q <= 2'd0;
      epoch_q <= {EPOCH_W{1'b0}};
      old_fill_q <= 1'b0;
      old_fill_q2 <= 1'b0;
    end else begin
      if (sdn_bc_valid) bc_open_q <= !sdn_bc_last;
      if (sdn_bc_first) bc_count_q <= 2'd1;
      else if (sdn_bc_valid) bc_count_q <= bc_count_q + 2'd1;
      if (sdn_bc_valid && sdn_bc_last) ack_wait_q <= 1'b1;
      else if (inv_ack) ack_wait_q <= 1'b0;
      if (sdn_bc_first) epoch_q <= sdn_bc_epoch;
      old_fill_q  <= old_fill;
      old_fill_q2 <= old_fill_q;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!(sdn_bc_first || sdn_bc_last) || sdn_bc_valid);
      assume (sdn_bc_single == (sdn_bc_first && sdn_bc_last));
      assume (!bc_open_q || (sdn_bc_valid && !sdn_bc_first));
      assume (!(sdn_bc_valid && !bc_open_q) || sdn_bc_first);
      assume (!sdn_bc_first || (!ack_wait_q && !old_fill_q && !old_fill_q2));
      assume (!(sdn_bc_valid && !sdn_bc_first && bc_count_q == BATCH_MAX - 1) || sdn_bc_last);
      assume (!sdn_bc_first || sdn_bc_epoch == epoch_q + 1'b1);
      assume (!(sdn_bc_valid && !sdn_bc_first) || sdn_bc_epoch == epoch_q);
    end
  end

  // Requests waiting for their result, by slice and MSHR ID
  reg [NUM_SLICES*NUM_IDS-1:0] pend_q;
  reg [NUM_SLICES*NUM_IDS-1:0] done_q;
  wire [NUM_SLICES-1:0] req_take = wreq_valid & wreq_ready;
  integer pend_i;
  integer take_i;
  integer reuse_i;
  integer check_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {(NUM_SLICES * NUM_IDS) {1'b0}};
      done_q <= {(NUM_SLICES * NUM_IDS) {1'b0}};
    end else begin
      for (pend_i = 0; pend_i < NUM_SLICES; pend_i = pend_i + 1) begin
        if (wrsp_valid[pend_i]) begin
          pend_q[pend_i*NUM_IDS+wrsp_mshr] <= 1'b0;
          done_q[pend_i*NUM_IDS+wrsp_mshr] <= 1'b1;
        end
        if (req_take[pend_i]) begin
          pend_q[pend_i*NUM_IDS+wreq[pend_i*WREQ_W+MREQ_MQID_LSB+:MSHR_ID_W]] <= 1'b1;
          done_q[pend_i*NUM_IDS+wreq[pend_i*WREQ_W+MREQ_MQID_LSB+:MSHR_ID_W]] <= 1'b0;
        end
      end
    end
  end

  // Raise a cancel only for a waiting request or in the cycle after its result,
  // hold it until the result, and drop it within two cycles of the result
  reg [NUM_SLICES*NUM_IDS-1:0] cancel_q;
  reg [NUM_SLICES*NUM_IDS-1:0] answer1_q;
  reg [NUM_SLICES*NUM_IDS-1:0] answer2_q;
  reg [NUM_SLICES*NUM_IDS-1:0] cancel_seen_q;
  reg [NUM_SLICES*NUM_IDS-1:0] answer_now;
  integer env_i;

  always @(*) begin
    answer_now = {(NUM_SLICES * NUM_IDS) {1'b0}};
    for (env_i = 0; env_i < NUM_SLICES; env_i = env_i + 1) begin
      if (wrsp_valid[env_i]) answer_now[env_i*NUM_IDS+wrsp_mshr] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= {(NUM_SLICES * NUM_IDS) {1'b0}};
      answer1_q <= {(NUM_SLICES * NUM_IDS) {1'b0}};
      answer2_q <= {(NUM_SLICES * NUM_IDS) {1'b0}};
      cancel_seen_q <= {(NUM_SLICES * NUM_IDS) {1'b0}};
    end else begin
      cancel_q <= wcancel;
      answer1_q <= answer_now;
      answer2_q <= answer1_q;
      cancel_seen_q <= (cancel_seen_q | (wcancel & pend_q)) & ~answer_now;
    end
  end

  always @(*) begin
    if (!rst_n) assume (wcancel == {(NUM_SLICES * MSHR_SLOTS) {1'b0}});
    for (env_i = 0; env_i < NUM_SLICES * NUM_IDS; env_i = env_i + 1) begin
      if (rst_n) begin
        assume (!wcancel[env_i] || pend_q[env_i] || answer1_q[env_i] || answer2_q[env_i]);
        assume (!(wcancel[env_i] && !cancel_q[env_i]) || pend_q[env_i] || answer1_q[env_i]);
        assume (!(cancel_q[env_i] && pend_q[env_i]) || wcancel[env_i]);
      end
    end
    for (env_i = 0; env_i < NUM_SLICES; env_i = env_i + 1) begin
      if (rst_n && req_take[env_i])
        assume (!wcancel[env_i*NUM_IDS+wreq[env_i*WREQ_W+MREQ_MQID_LSB+:MSHR_ID_W]]);
    end
  end

  // Watch one request, picked freely at its acceptance, until its result
  reg watch_q;
  reg watch_used_q;
  reg [NUM_SLICES-1:0] watch_slice_q;
  reg [MSHR_ID_W-1:0] watch_id_q;
  reg [REQ_FREE_W-1:0] watch_req_q;
  reg [LEFT_W-1:0] left_q;
  wire [WREQ_W-1:0] watch_word = pst_cut_request(watch_req_q);
  wire watch_stale = watch_q && sdn_bc_valid && pst_inv_stales_walk(
      sdn_bc_desc,
      watch_word[MREQ_CTX_LSB+CTX_MODE_LSB+:MODE_W],
      watch_word[MREQ_CTX_LSB+CTX_VMID_LSB+:VMID_W],
      watch_word[MREQ_CTX_LSB+CTX_TAGID_LSB+:TAGID_W],
      watch_word[MREQ_VPN_LSB+:PN_W]
  );
  wire watch_answer = |(wrsp_valid & watch_slice_q) && wrsp_mshr == watch_id_q;

  // Count down from acceptance, and again from each descriptor that stales the walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= 1'b0;
      watch_used_q <= 1'b0;
      watch_slice_q <= {NUM_SLICES{1'b0}};
      watch_id_q <= {MSHR_ID_W{1'b0}};
      watch_req_q <= {REQ_FREE_W{1'b0}};
      left_q <= {LEFT_W{1'b0}};
    end else begin
      if (left_q != {LEFT_W{1'b0}}) left_q <= left_q - 1'b1;
      if (watch_stale) left_q <= STALE_BOUND;
      if (watch_q && watch_answer) watch_q <= 1'b0;
      for (take_i = 0; take_i < NUM_SLICES; take_i = take_i + 1) begin
        if (req_take[take_i] && watch_pick && !watch_used_q) begin
          watch_q <= 1'b1;
          watch_used_q <= 1'b1;
          watch_slice_q <= 1 << take_i;
          watch_id_q <= wreq[take_i*WREQ_W+MREQ_MQID_LSB+:MSHR_ID_W];
          watch_req_q <= wreq_free[take_i*REQ_FREE_W+:REQ_FREE_W];
          left_q <= WALK_BOUND;
        end
      end
    end
  end

  // Count down from the rise of the watched request's cancel
  reg cancel_on_q;
  reg [LEFT_W-1:0] cancel_left_q;
  reg watch_cancel_rise;
  integer rise_i;

  always @(*) begin
    watch_cancel_rise = 1'b0;
    for (rise_i = 0; rise_i < NUM_SLICES; rise_i = rise_i + 1) begin
      if (watch_slice_q[rise_i] && wcancel[rise_i*NUM_IDS+watch_id_q] &&
          !cancel_q[rise_i*NUM_IDS+watch_id_q])
        watch_cancel_rise = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_on_q   <= 1'b0;
      cancel_left_q <= {LEFT_W{1'b0}};
    end else begin
      if (cancel_left_q != {LEFT_W{1'b0}}) cancel_left_q <= cancel_left_q - 1'b1;
      if (watch_q && watch_cancel_rise && !watch_answer && !cancel_on_q) begin
        cancel_on_q   <= 1'b1;
        cancel_left_q <= CANCEL_BOUND - 1;
      end
      if (watch_answer || !watch_q) cancel_on_q <= 1'b0;
    end
  end

  wire cancel_due = !(cancel_on_q && cancel_left_q == {LEFT_W{1'b0}} && !watch_answer);

  // Slices never reuse an MSHR ID that waits for its result
  always @(*) begin
    for (reuse_i = 0; reuse_i < NUM_SLICES; reuse_i = reuse_i + 1) begin
      if (rst_n && req_take[reuse_i])
        assume (!pend_q[reuse_i*NUM_IDS+wreq[reuse_i*WREQ_W+MREQ_MQID_LSB+:MSHR_ID_W]]);
    end
  end

  // Check results against waiting requests
  reg  rsp_owned;
  reg  rsp_first;
  wire answer_due = !(watch_q && left_q == {LEFT_W{1'b0}});

  always @(*) begin
    rsp_owned = 1'b1;
    rsp_first = ((wrsp_valid & (wrsp_valid - 1'b1)) == {NUM_SLICES{1'b0}});
    for (check_i = 0; check_i < NUM_SLICES; check_i = check_i + 1) begin
      if (wrsp_valid[check_i] && !pend_q[check_i*NUM_IDS+wrsp_mshr]) rsp_owned = 1'b0;
      if (wrsp_valid[check_i] && done_q[check_i*NUM_IDS+wrsp_mshr]) rsp_first = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (CHECK == CHECK_OWNED) a_walk_owned : assert (rsp_owned);
      if (CHECK == CHECK_ONCE) a_walk_once : assert (rsp_first);
      if (CHECK == CHECK_BOUND) a_walk_bound : assert (answer_due);
      if (CHECK == CHECK_CANCEL) a_walk_cancel_bound : assert (cancel_due);
    end
  end

  // Context phases and step events of pst_walk_ctl and pst_walk_step
  localparam [3:0] PH_IDLE = 4'd0;
  localparam [3:0] PH_S1LK = 4'd1;
  localparam [3:0] PH_S1WAIT = 4'd2;
  localparam [3:0] PH_S2LK = 4'd3;
  localparam [3:0] PH_S2WAIT = 4'd4;
  localparam [3:0] PH_RDREQ = 4'd5;
  localparam [3:0] PH_RDWAIT = 4'd6;
  localparam [3:0] PH_STEP = 4'd7;
  localparam [3:0] PH_STEPPING = 4'd8;
  localparam [3:0] PH_ADREQ = 4'd9;
  localparam [3:0] PH_ADWAIT = 4'd10;
  localparam [3:0] PH_DONE = 4'd11;
  localparam [3:0] PH_FILL = 4'd12;
  localparam [1:0] EV_S1 = 2'd0;
  localparam [1:0] EV_S2 = 2'd1;
  localparam [2:0] TGT_FINAL = 3'd4;

  // Latest timer value of an expired context in each phase
  // The longest path after expiry is a leaf read answered in its last
  // cycle, the final stage-2 lookup, a restart without the S1WC, one stage-1
  // and one stage-2 lookup, and the timeout in RDREQ. With two contexts each
  // arbiter wait takes up to two cycles, and each lookup waits PWC_LAT + 1.
  localparam LATE_READ = TIMEOUT + 2;
  localparam LATE_S2_FINAL = LATE_READ + 4 + PWC_LAT;
  localparam LATE_S1 = LATE_S2_FINAL + 6 + PWC_LAT;
  localparam LATE_S2 = LATE_S1 + 5 + PWC_LAT;
  localparam LATE_REQ = LATE_S2 + 5;
  localparam LATE_DONE = LATE_REQ + 3;

  function automatic [7:0] pst_late_limit;
    input [3:0] phase;
    input [1:0] step_event;
    input final_target;
    begin
      case (phase)
        PH_S1LK: pst_late_limit = LATE_S1 - 1 - PWC_LAT;
        PH_S1WAIT: pst_late_limit = LATE_S1;
        PH_S2LK: pst_late_limit = (final_target ? LATE_S2_FINAL : LATE_S2) - 1 - PWC_LAT;
        PH_S2WAIT: pst_late_limit = final_target ? LATE_S2_FINAL : LATE_S2;
        PH_STEP, PH_STEPPING: begin
          if (step_event == EV_S1) pst_late_limit = LATE_S1 + 2;
          else if (step_event == EV_S2)
            pst_late_limit = (final_target ? LATE_S2_FINAL : LATE_S2) + 2;
          else pst_late_limit = LATE_READ + 1;
          if (phase == PH_STEPPING) pst_late_limit = pst_late_limit + 1;
        end
        PH_RDREQ, PH_ADREQ: pst_late_limit = LATE_REQ;
        PH_DONE: pst_late_limit = LATE_DONE;
        default: pst_late_limit = LATE_READ;
      endcase
    end
  endfunction

  // Note the context that takes the watched request
  reg [WCTX_W-1:0] watch_ctx_q;
  reg [WCTX_W-1:0] alloc_ctx;
  reg [SLICE_ID_W-1:0] watch_slice;
  integer alloc_i;
  integer watch_i;

  always @(*) begin
    alloc_ctx = {WCTX_W{1'b0}};
    for (alloc_i = 0; alloc_i < NUM_WALKERS; alloc_i = alloc_i + 1) begin
      if (u_dut.alloc_take[alloc_i]) alloc_ctx = alloc_i;
    end

    watch_slice = {SLICE_ID_W{1'b0}};
    for (watch_i = 0; watch_i < NUM_SLICES; watch_i = watch_i + 1) begin
      if (watch_slice_q[watch_i]) watch_slice = watch_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) watch_ctx_q <= {WCTX_W{1'b0}};
    else if (|req_take && watch_pick && !watch_used_q) watch_ctx_q <= alloc_ctx;
  end

  // Check every context against the shared registers and its walk limit
  reg track_ok;
  reg late_ok;
  reg [3:0] ctx_phase;
  reg [CSR_TIMEOUT_W-1:0] ctx_timer;
  reg ctx_busy;
  reg [7:0] ctx_late;
  reg [2:0] s1_flight;
  reg [2:0] s2_flight;
  reg rd_held;
  reg ad_held;
  reg [NUM_WALKERS-1:0] in_s2lk;
  integer ctx_c;
  integer pipe_c;

  always @(*) begin
    track_ok = 1'b1;
    late_ok  = 1'b1;
    for (ctx_c = 0; ctx_c < NUM_WALKERS; ctx_c = ctx_c + 1) begin
      ctx_phase = u_dut.u_ctl.w_phase[ctx_c];
      ctx_timer = u_dut.u_ctl.w_timer[ctx_c];
      ctx_busy = ctx_phase != PH_IDLE && ctx_phase != PH_FILL;
      in_s2lk[ctx_c] = ctx_phase == PH_S2LK;

      // Count the lookups in flight for the context
      s1_flight = u_dut.u_ctl.s1lk_v_q && u_dut.u_ctl.s1lk_ctx_q == ctx_c;
      s2_flight = u_dut.u_ctl.s2lk_v_q && u_dut.u_ctl.s2lk_ctx_q == ctx_c;
      for (pipe_c = 0; pipe_c < PWC_LAT; pipe_c = pipe_c + 1) begin
        s1_flight = s1_flight + (u_dut.u_ctl.s1p_v[pipe_c] &&
                                 u_dut.u_ctl.s1p_ctx[pipe_c*WCTX_W+:WCTX_W] == ctx_c);
        s2_flight = s2_flight + (u_dut.u_ctl.s2p_v[pipe_c] &&
                                 u_dut.u_ctl.s2p_ctx[pipe_c*WCTX_W+:WCTX_W] == ctx_c);
      end
      rd_held = u_dut.u_ctl.rd_v_q && u_dut.u_ctl.rd_ctx_q == ctx_c;
      ad_held = u_dut.u_ctl.ad_v_q && u_dut.u_ctl.ad_ctx_q == ctx_c;

      // Match each wait with exactly one lookup, read or update
      if (ctx_phase > PH_FILL) track_ok = 1'b0;
      if (s1_flight != (ctx_phase == PH_S1WAIT)) track_ok = 1'b0;
      if (s2_flight != (ctx_phase == PH_S2WAIT)) track_ok = 1'b0;
      if (ctx_phase == PH_STEPPING && u_dut.u_ctl.eng_ctx_q != ctx_c) track_ok = 1'b0;
      if ((ctx_phase == PH_RDWAIT) != (rd_out_q[ctx_c] || rd_held) || (rd_out_q[ctx_c] && rd_held))
        track_ok = 1'b0;
      if ((ctx_phase == PH_ADWAIT) != (ad_out_q[ctx_c] || ad_held) || (ad_out_q[ctx_c] && ad_held))
        track_ok = 1'b0;
      if (ad_out_q[ctx_c] && ad_stale_q[ctx_c] && !u_dut.u_ctl.w_stale[ctx_c]) track_ok = 1'b0;
      if (ctx_busy && u_dut.w_slice[ctx_c] >= NUM_SLICES) track_ok = 1'b0;

      // Bound the timer of an expired context by its phase
      if (ctx_busy && u_dut.u_ctl.w_expired[ctx_c] != (ctx_timer > TIMEOUT)) late_ok = 1'b0;
      ctx_late = pst_late_limit(ctx_phase, u_dut.w_ev[ctx_c], u_dut.w_s2tgt[ctx_c] == TGT_FINAL);
      if (ctx_busy && ctx_timer > TIMEOUT && ctx_timer > ctx_late) late_ok = 1'b0;
    end
    if (u_dut.u_ctl.rd_v_q && u_dut.u_ctl.rd_ctx_q >= NUM_WALKERS) track_ok = 1'b0;
    if (u_dut.u_ctl.ad_v_q && u_dut.u_ctl.ad_ctx_q >= NUM_WALKERS) track_ok = 1'b0;
    if ((in_s2lk & (in_s2lk - 1'b1)) != {NUM_WALKERS{1'b0}}) track_ok = 1'b0;
  end

  // Check that every context and the result register hold a waiting request
  reg owner_ok;
  reg [3:0] owner_phase;
  reg [3:0] other_phase;
  reg owner_busy;
  reg [SLICE_ID_W-1:0] owner_slice;
  reg [MSHR_ID_W-1:0] owner_id;
  integer owner_c;
  integer other_c;

  always @(*) begin
    owner_ok = 1'b1;
    owner_slice = u_dut.u_out.wrsp_slice_q;
    owner_id = u_dut.u_out.wrsp_mshr_q;
    if (u_dut.u_out.wrsp_v_q && (owner_slice >= NUM_SLICES || !pend_q[owner_slice*NUM_IDS+owner_id] ||
                                 done_q[owner_slice*NUM_IDS+owner_id]))
      owner_ok = 1'b0;
    for (owner_c = 0; owner_c < NUM_WALKERS; owner_c = owner_c + 1) begin
      owner_phase = u_dut.u_ctl.w_phase[owner_c];
      owner_busy = owner_phase != PH_IDLE && owner_phase != PH_FILL;
      owner_slice = u_dut.w_slice[owner_c];
      owner_id = u_dut.w_mshr[owner_c];
      if (owner_busy && (!pend_q[owner_slice*NUM_IDS+owner_id] || done_q[owner_slice*NUM_IDS+owner_id]))
        owner_ok = 1'b0;

      // Give no two busy contexts the same request
      for (other_c = owner_c + 1; other_c < NUM_WALKERS; other_c = other_c + 1) begin
        other_phase = u_dut.u_ctl.w_phase[other_c];
        if (owner_busy && other_phase != PH_IDLE && other_phase != PH_FILL &&
            u_dut.w_slice[other_c] == owner_slice && u_dut.w_mshr[other_c] == owner_id)
          owner_ok = 1'b0;
      end
    end
  end

  // Check that the watched request stays in its context with time to spare
  reg held_ok;
  reg [3:0] watch_phase;
  reg watch_busy;
  reg [CSR_TIMEOUT_W:0] watch_slack;

  always @(*) begin
    held_ok = 1'b1;
    watch_phase = u_dut.u_ctl.w_phase[watch_ctx_q];
    watch_busy = watch_phase != PH_IDLE && watch_phase != PH_FILL;
    watch_slack = left_q + u_dut.u_ctl.w_timer[watch_ctx_q];
    if (watch_q) begin
      if (watch_ctx_q >= NUM_WALKERS || (watch_slice_q & (watch_slice_q - 1'b1)) != 0 ||
          watch_slice_q == 0)
        held_ok = 1'b0;

      // Hold the request until its result is in the result register
      if (!watch_busy && !(u_dut.u_out.wrsp_v_q && u_dut.u_out.wrsp_slice_q == watch_slice &&
                           u_dut.u_out.wrsp_mshr_q == watch_id_q))
        held_ok = 1'b0;
      if (watch_busy) begin
        if (u_dut.w_slice[watch_ctx_q] != watch_slice || u_dut.w_mshr[watch_ctx_q] != watch_id_q)
          held_ok = 1'b0;
        if (u_dut.w_mode[watch_ctx_q] != watch_word[MREQ_CTX_LSB+CTX_MODE_LSB+:MODE_W] ||
            u_dut.w_vmid[watch_ctx_q] != watch_word[MREQ_CTX_LSB+CTX_VMID_LSB+:VMID_W] ||
            u_dut.w_tagid[watch_ctx_q] != watch_word[MREQ_CTX_LSB+CTX_TAGID_LSB+:TAGID_W] ||
            u_dut.w_vpn[watch_ctx_q] != watch_word[MREQ_VPN_LSB+:PN_W])
          held_ok = 1'b0;

        // Keep one walk of allowance past the timer, or two while the walk is stale
        if (watch_slack < (u_dut.u_ctl.w_stale[watch_ctx_q] ? STALE_BOUND : WALK_BOUND))
          held_ok = 1'b0;
      end
    end
  end

  // Prove the invariants in every task
  always @(posedge clk) begin
    if (rst_n) begin
      a_walk_track : assert (track_ok);
      a_walk_late : assert (late_ok);
      a_walk_owner : assert (owner_ok);
      a_walk_held : assert (held_ok);
    end
  end

  // Follow every context's request and cancel from the ports
  reg [NUM_WALKERS-1:0] ctx_live_q;
  reg [NUM_WALKERS-1:0] ctx_cancel_q;
  reg [NUM_WALKERS*4-1:0] ctx_id_q;
  reg [3:0] take_id;
  reg [NUM_WALKERS-1:0] ctx_cancel_bit;
  integer cid_i;

  always @(*) begin
    take_id = 4'd0;
    for (cid_i = 0; cid_i < NUM_SLICES; cid_i = cid_i + 1) begin
      if (req_take[cid_i]) take_id = cid_i * NUM_IDS + wreq[cid_i*WREQ_W+MREQ_MQID_LSB+:MSHR_ID_W];
    end
    for (cid_i = 0; cid_i < NUM_WALKERS; cid_i = cid_i + 1) begin
      ctx_cancel_bit[cid_i] = wcancel[ctx_id_q[cid_i*4+:4]];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_live_q   <= {NUM_WALKERS{1'b0}};
      ctx_cancel_q <= {NUM_WALKERS{1'b0}};
      ctx_id_q     <= {(NUM_WALKERS * 4) {1'b0}};
    end else begin
      for (cid_i = 0; cid_i < NUM_WALKERS; cid_i = cid_i + 1) begin
        if (u_dut.alloc_take[cid_i]) begin
          ctx_live_q[cid_i] <= 1'b1;
          ctx_cancel_q[cid_i] <= 1'b0;
          ctx_id_q[cid_i*4+:4] <= take_id;
        end else if (u_dut.u_ctl.done_valid && u_dut.u_ctl.done_sel == cid_i) begin
          ctx_live_q[cid_i]   <= 1'b0;
          ctx_cancel_q[cid_i] <= 1'b0;
        end else if (ctx_live_q[cid_i] && ctx_cancel_bit[cid_i]) begin
          ctx_cancel_q[cid_i] <= 1'b1;
        end
      end
    end
  end

  // Cycles a cancelled context may still need for its result
  function automatic [LEFT_W-1:0] pst_cancel_need;
    input [3:0] phase;
    input [2:0] lookup_left;
    begin
      case (phase)
        PH_S1WAIT, PH_S2WAIT: pst_cancel_need = lookup_left + 3;
        PH_RDWAIT, PH_ADWAIT: pst_cancel_need = 4;
        default: pst_cancel_need = 2;
      endcase
    end
  endfunction

  // Check the cancel flags against the ports, and the watched cancel against its bound
  reg cancel_ok;
  reg [3:0] cxl_phase;
  reg cxl_busy;
  reg cxl_flag;
  reg [3:0] cxl_id;
  reg [2:0] cxl_left;
  reg watch_in_result;
  reg [3:0] result_id;
  wire result_cancelled = u_dut.u_out.wrsp_rec_q[RREC_STATUS_LSB+:STATUS_W] == STATUS_CANCELLED;
  integer cxl_c;
  integer cxl_p;

  always @(*) begin
    cancel_ok = 1'b1;
    for (cxl_c = 0; cxl_c < NUM_WALKERS; cxl_c = cxl_c + 1) begin
      cxl_phase = u_dut.u_ctl.w_phase[cxl_c];
      cxl_busy = cxl_phase != PH_IDLE && cxl_phase != PH_FILL;
      cxl_flag = u_dut.u_ctl.w_cancel[cxl_c];
      cxl_id = u_dut.w_slice[cxl_c] * NUM_IDS + u_dut.w_mshr[cxl_c];
      if (ctx_live_q[cxl_c] != cxl_busy) cancel_ok = 1'b0;
      if (cxl_busy && ctx_id_q[cxl_c*4+:4] != cxl_id) cancel_ok = 1'b0;
      if (cxl_flag != (cxl_busy && ctx_cancel_q[cxl_c])) cancel_ok = 1'b0;
      if (cxl_flag && !cancel_seen_q[cxl_id]) cancel_ok = 1'b0;
      if (cxl_flag && cxl_phase != PH_S1WAIT && cxl_phase != PH_S2WAIT && cxl_phase != PH_RDWAIT &&
          cxl_phase != PH_ADWAIT && cxl_phase != PH_DONE)
        cancel_ok = 1'b0;
      if (cxl_flag && u_dut.u_ctl.rd_v_q && u_dut.u_ctl.rd_ctx_q == cxl_c) cancel_ok = 1'b0;
      if (cxl_flag && u_dut.u_ctl.ad_v_q && u_dut.u_ctl.ad_ctx_q == cxl_c) cancel_ok = 1'b0;
    end

    // Answer a cancelled result register only for a seen cancel
    result_id = u_dut.u_out.wrsp_slice_q * NUM_IDS + u_dut.u_out.wrsp_mshr_q;
    if (u_dut.u_out.wrsp_v_q && result_cancelled && !cancel_seen_q[result_id]) cancel_ok = 1'b0;
    if (cancel_count != (u_dut.u_out.wrsp_v_q && result_cancelled)) cancel_ok = 1'b0;

    // Find how long the watched cancelled walk may still take
    watch_in_result = u_dut.u_out.wrsp_v_q && u_dut.u_out.wrsp_slice_q == watch_slice &&
        u_dut.u_out.wrsp_mshr_q == watch_id_q;
    cxl_phase = u_dut.u_ctl.w_phase[watch_ctx_q];
    cxl_left = 3'd0;
    if (cxl_phase == PH_S1WAIT) begin
      if (u_dut.u_ctl.s1lk_v_q) cxl_left = PWC_LAT;
      for (cxl_p = 0; cxl_p < PWC_LAT; cxl_p = cxl_p + 1) begin
        if (u_dut.u_ctl.s1p_v[cxl_p] && u_dut.u_ctl.s1p_ctx[cxl_p*WCTX_W+:WCTX_W] == watch_ctx_q)
          cxl_left = PWC_LAT - 1 - cxl_p;
      end
    end
    if (cxl_phase == PH_S2WAIT) begin
      if (u_dut.u_ctl.s2lk_v_q) cxl_left = PWC_LAT;
      for (cxl_p = 0; cxl_p < PWC_LAT; cxl_p = cxl_p + 1) begin
        if (u_dut.u_ctl.s2p_v[cxl_p] && u_dut.u_ctl.s2p_ctx[cxl_p*WCTX_W+:WCTX_W] == watch_ctx_q)
          cxl_left = PWC_LAT - 1 - cxl_p;
      end
    end
    if (cancel_on_q) begin
      if (!watch_q || cancel_left_q > CANCEL_BOUND - 1) cancel_ok = 1'b0;
      if (!watch_in_result && !(watch_busy && u_dut.u_ctl.w_cancel[watch_ctx_q] &&
                                cancel_left_q >= pst_cancel_need(
              cxl_phase, cxl_left
          )))
        cancel_ok = 1'b0;
    end
  end

  // Hand no read or update to a cancelled context, fill none, and raise no event
  wire cancel_handover = (rd_valid && rd_ready && ctx_cancel_q[rd_ctx]) ||
      (ad_valid && ad_ready && ctx_cancel_q[ad_ctx]);
  wire cancel_fill = (u_dut.u_ctl.s1f_valid && ctx_cancel_q[u_dut.u_ctl.s1f_sel]) ||
      (u_dut.u_ctl.s2wcf_valid && ctx_cancel_q[u_dut.u_ctl.s2wcf_sel]) ||
      (u_dut.u_ctl.ntf_valid && ctx_cancel_q[u_dut.u_ctl.ntf_sel]);
  wire rsp_cancelled = (wrsp_valid != {NUM_SLICES{1'b0}}) &&
      wrsp_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_CANCELLED;
  reg cancel_owned;
  integer own_i;

  always @(*) begin
    cancel_owned = 1'b1;
    for (own_i = 0; own_i < NUM_SLICES; own_i = own_i + 1) begin
      if (wrsp_valid[own_i] && rsp_cancelled && !cancel_seen_q[own_i*NUM_IDS+wrsp_mshr])
        cancel_owned = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_walk_cancel_track : assert (cancel_ok);
      if (CHECK == CHECK_CANCEL) begin
        a_walk_cancel_owned : assert (cancel_owned);
        a_walk_cancel_no_handover : assert (!cancel_handover);
        a_walk_cancel_no_fill : assert (!cancel_fill);
        a_walk_cancel_no_ras : assert (!(rsp_cancelled && ras_valid));
        a_walk_cancel_count : assert (cancel_count == rsp_cancelled);
      end
    end
  end

  // Note a descriptor that stales the watched walk
  reg watch_staled_q;
  reg watch_read_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_staled_q <= 1'b0;
      watch_read_q   <= 1'b0;
    end else begin
      if (watch_stale) watch_staled_q <= 1'b1;
      if (watch_q && cancel_valid && cancel_ctx == watch_ctx_q && cancel_on_q) watch_read_q <= 1'b1;
    end
  end

  // Reach reads, updates and their outcomes on the watched walk
  wire watch_ad_rsp = watch_q && ad_rsp_valid && ad_rsp_ctx == watch_ctx_q;

  always @(posedge clk) begin
    if (rst_n && CHECK == CHECK_REACH) begin
      c_walk_read : cover (watch_q && rd_out_q[watch_ctx_q]);
      c_walk_update : cover (watch_q && ad_out_q[watch_ctx_q]);
      c_walk_changed : cover (watch_ad_rsp && ad_rsp_status == AD_ST_CHANGED);
      c_walk_aborted : cover (watch_ad_rsp && ad_rsp_status == AD_ST_ABORTED);
      c_walk_cancel : cover (watch_q && cancel_valid && cancel_ctx == watch_ctx_q);
      c_walk_translate : cover (watch_answer && wrsp_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_OK);
      c_walk_stale_answer : cover (watch_answer && watch_staled_q);
      c_walk_marked_answer :
      cover (watch_answer && wrsp_rec[RREC_AO_LSB] && wrsp_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_OK);
      c_walk_cancelled : cover (watch_answer && rsp_cancelled);
      c_walk_cancel_read : cover (watch_answer && rsp_cancelled && watch_read_q);
      c_walk_cancel_cross : cover (watch_answer && !rsp_cancelled && watch_cancel_rise);
    end
  end

  // Follow the answer-only mark of every context from the ports
  reg [NUM_WALKERS-1:0] mark_q;
  reg [NUM_WALKERS*REQ_FREE_W-1:0] ctx_free_q;
  reg [NUM_WALKERS-1:0] mark_now;
  reg [REQ_FREE_W-1:0] take_free;
  reg [WREQ_W-1:0] take_word;
  reg [WREQ_W-1:0] ctx_word;
  reg take_mark;
  integer mark_i;
  integer shadow_i;
  integer free_i;

  always @(*) begin
    take_free = {REQ_FREE_W{1'b0}};
    for (free_i = 0; free_i < NUM_SLICES; free_i = free_i + 1) begin
      if (req_take[free_i]) take_free = wreq_free[free_i*REQ_FREE_W+:REQ_FREE_W];
    end
    take_word = pst_cut_request(take_free);
    take_mark = take_word[MREQ_MARK_LSB] || (sdn_bc_valid && pst_inv_marks(
      sdn_bc_desc,
      take_word[MREQ_CTX_LSB+CTX_MODE_LSB+:MODE_W],
      take_word[MREQ_CTX_LSB+CTX_VMID_LSB+:VMID_W],
      take_word[MREQ_CTX_LSB+CTX_TAGID_LSB+:TAGID_W]
    ));
    for (mark_i = 0; mark_i < NUM_WALKERS; mark_i = mark_i + 1) begin
      ctx_word = pst_cut_request(ctx_free_q[mark_i*REQ_FREE_W+:REQ_FREE_W]);
      mark_now[mark_i] = sdn_bc_valid && pst_inv_marks(
        sdn_bc_desc,
        ctx_word[MREQ_CTX_LSB+CTX_MODE_LSB+:MODE_W],
        ctx_word[MREQ_CTX_LSB+CTX_VMID_LSB+:VMID_W],
        ctx_word[MREQ_CTX_LSB+CTX_TAGID_LSB+:TAGID_W]
      );
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= {NUM_WALKERS{1'b0}};
      ctx_free_q <= {(NUM_WALKERS * REQ_FREE_W) {1'b0}};
    end else begin
      for (shadow_i = 0; shadow_i < NUM_WALKERS; shadow_i = shadow_i + 1) begin
        if (u_dut.alloc_take[shadow_i]) begin
          mark_q[shadow_i] <= take_mark;
          ctx_free_q[shadow_i*REQ_FREE_W+:REQ_FREE_W] <= take_free;
        end else if (mark_now[shadow_i]) begin
          mark_q[shadow_i] <= 1'b1;
        end
      end
    end
  end

  // Check the marks of the busy contexts and the fills they pick
  reg mark_ok;
  reg fill_marked;
  reg [3:0] mark_phase;
  reg [WREQ_W-1:0] chk_word;
  integer fill_c;

  always @(*) begin
    mark_ok = 1'b1;
    fill_marked = 1'b0;
    for (fill_c = 0; fill_c < NUM_WALKERS; fill_c = fill_c + 1) begin
      mark_phase = u_dut.u_ctl.w_phase[fill_c];
      chk_word   = pst_cut_request(ctx_free_q[fill_c*REQ_FREE_W+:REQ_FREE_W]);
      if (mark_phase != PH_IDLE) begin
        if (u_dut.u_ctl.w_mark[fill_c] != mark_q[fill_c]) mark_ok = 1'b0;
        if (u_dut.w_mode[fill_c] != chk_word[MREQ_CTX_LSB+CTX_MODE_LSB+:MODE_W] ||
            u_dut.w_vmid[fill_c] != chk_word[MREQ_CTX_LSB+CTX_VMID_LSB+:VMID_W] ||
            u_dut.w_tagid[fill_c] != chk_word[MREQ_CTX_LSB+CTX_TAGID_LSB+:TAGID_W])
          mark_ok = 1'b0;
      end
      if (mark_phase == PH_FILL && mark_q[fill_c]) mark_ok = 1'b0;

      // Take the mark of this cycle too, as the fill leaves in the next one
      if (mark_q[fill_c] || mark_now[fill_c]) begin
        if (u_dut.u_ctl.s1f_valid && u_dut.u_ctl.s1f_sel == fill_c) fill_marked = 1'b1;
        if (u_dut.u_ctl.s2wcf_valid && u_dut.u_ctl.s2wcf_sel == fill_c) fill_marked = 1'b1;
        if (u_dut.u_ctl.ntf_valid && u_dut.u_ctl.ntf_sel == fill_c) fill_marked = 1'b1;
      end
    end
  end

  // Follow whether each context was marked before its last walk-cache answer
  reg [NUM_WALKERS-1:0] answer_marked_q;
  integer answer_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_marked_q <= {NUM_WALKERS{1'b0}};
    end else begin
      for (answer_i = 0; answer_i < NUM_WALKERS; answer_i = answer_i + 1) begin
        if (u_dut.s1_take[answer_i] || u_dut.s2_take[answer_i]) begin
          answer_marked_q[answer_i] <= mark_q[answer_i];
        end
      end
    end
  end

  // Find a walk-cache hit that the engine uses for such a context
  wire eng_cache_hit = (u_dut.u_step.st_ev == 2'd0 && u_dut.u_step.step_s1_use) ||
      (u_dut.u_step.st_ev == 2'd1 && (u_dut.u_step.step_n_hit || u_dut.u_step.step_w_hit));
  wire marked_hit = u_dut.step_take[u_dut.eng_ctx] && answer_marked_q[u_dut.eng_ctx] &&
      eng_cache_hit;

  always @(posedge clk) begin
    if (rst_n && CHECK == CHECK_FILL) begin
      a_walk_mark : assert (mark_ok);
      a_walk_no_marked_fill : assert (!fill_marked);
      a_walk_marked_nocache : assert (!marked_hit);
    end
  end

endmodule
