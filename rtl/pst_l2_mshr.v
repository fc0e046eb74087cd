// L2 slice miss handling

module pst_l2_mshr (
    clk,
    rst_n,
    s3_valid,
    s3_miss,
    s3_replay,
    s3_rslot,
    s3_req,
    wreq_valid,
    wreq_ready,
    wreq,
    wrsp_valid,
    wrsp_mshr,
    wrsp_rec,
    slice_epoch,
    batch_single,
    batch_desc,
    fill_valid,
    fill_ctx,
    fill_vpn,
    fill_rec,
    fill_grant,
    bc_valid,
    fwd_valid,
    fwd_dest,
    fwd_mqid,
    fwd_rec,
    fwd_grant,
    replay_valid,
    replay_req,
    replay_slot,
    replay_grant,
    free_waiters,
    free_replays,
    old_fill
);

  parameter NUM_MSHRS = 8;
  parameter NUM_WAITERS = 16;
  parameter NUM_REPLAYS = 4;

  `include "pst_defs.vh"
  // The shared coverage functions leave some descriptor fields unused
  /* verilator lint_off UNUSEDSIGNAL */
  `include "pst_inv_match.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  localparam MS_W = $clog2(NUM_MSHRS);
  localparam WT_W = $clog2(NUM_WAITERS);
  localparam WT_CNT_W = $clog2(NUM_WAITERS + 1);
  localparam RP_W = $clog2(NUM_REPLAYS);
  localparam RP_CNT_W = $clog2(NUM_REPLAYS + 1);

  // MSHR states
  localparam MST_W = 2;
  localparam [MST_W-1:0] MST_REQ = 2'd0;
  localparam [MST_W-1:0] MST_WAIT = 2'd1;
  localparam [MST_W-1:0] MST_RESP = 2'd2;

  input clk;
  input rst_n;

  input s3_valid;
  input s3_miss;
  input s3_replay;
  input [RP_W-1:0] s3_rslot;
  input [SREQ_W-1:0] s3_req;

  output wreq_valid;
  input wreq_ready;
  output [WREQ_W-1:0] wreq;
  input wrsp_valid;
  input [MSHR_ID_W-1:0] wrsp_mshr;
  input [RREC_W-1:0] wrsp_rec;

  input [EPOCH_W-1:0] slice_epoch;
  input batch_single;
  input [INVD_W-1:0] batch_desc;

  output fill_valid;
  output [CTX_W-1:0] fill_ctx;
  output [PN_W-1:0] fill_vpn;
  output [RREC_W-1:0] fill_rec;
  input fill_grant;
  input bc_valid;

  output fwd_valid;
  output [TLB_ID_W-1:0] fwd_dest;
  output [MQ_ID_W-1:0] fwd_mqid;
  output [RREC_W-1:0] fwd_rec;
  input fwd_grant;

  output replay_valid;
  output [SREQ_W-1:0] replay_req;
  output [RP_W-1:0] replay_slot;
  input replay_grant;

  output [WT_CNT_W-1:0] free_waiters;
  output [RP_CNT_W-1:0] free_replays;
  output old_fill;

  // MSHR entries
  reg [NUM_MSHRS-1:0] ms_valid_q;
  reg [MST_W-1:0] ms_state_q[0:NUM_MSHRS-1];
  reg [CTX_W-1:0] ms_ctx_q[0:NUM_MSHRS-1];
  reg [PN_W-1:0] ms_vpn_q[0:NUM_MSHRS-1];
  reg [CORE_W-1:0] ms_core_q[0:NUM_MSHRS-1];
  reg [ACC_W-1:0] ms_acc_q[0:NUM_MSHRS-1];
  reg [NUM_MSHRS-1:0] ms_user_q;
  reg [RREC_W-1:0] ms_rec_q[0:NUM_MSHRS-1];
  reg [NUM_MSHRS-1:0] ms_fill_q;

  // Waiting requesters
  reg [NUM_WAITERS-1:0] wt_valid_q;
  reg [MS_W-1:0] wt_mshr_q[0:NUM_WAITERS-1];
  reg [TLB_ID_W-1:0] wt_dest_q[0:NUM_WAITERS-1];
  reg [MQ_ID_W-1:0] wt_mqid_q[0:NUM_WAITERS-1];
  reg [ACC_W-1:0] wt_acc_q[0:NUM_WAITERS-1];
  reg [NUM_WAITERS-1:0] wt_user_q;
  reg [CORE_W-1:0] wt_core_q[0:NUM_WAITERS-1];

  // Requests parked while every MSHR is busy
  reg [NUM_REPLAYS-1:0] rp_valid_q;
  reg [NUM_REPLAYS-1:0] rp_busy_q;
  reg [SREQ_W-1:0] rp_req_q[0:NUM_REPLAYS-1];

  // Walk request register
  reg wq_busy_q;
  reg [MS_W-1:0] wq_idx_q;


  // Split the request at S3
  wire [MREQ_W-1:0] s3_mreq = s3_req[SREQ_MREQ_LSB+:MREQ_W];
  wire [CTX_W-1:0] s3_ctx = s3_mreq[MREQ_CTX_LSB+:CTX_W];
  wire [PN_W-1:0] s3_vpn = s3_mreq[MREQ_VPN_LSB+:PN_W];
  wire [ACC_W-1:0] s3_acc = s3_mreq[MREQ_ACC_LSB+:ACC_W];
  wire s3_user = s3_mreq[MREQ_USER_LSB];
  wire [CORE_W-1:0] s3_core = s3_mreq[MREQ_CORE_LSB+:CORE_W];
  wire [MQ_ID_W-1:0] s3_mqid = s3_mreq[MREQ_MQID_LSB+:MQ_ID_W];
  wire [TLB_ID_W-1:0] s3_src = s3_req[SREQ_SRC_LSB+:TLB_ID_W];

  // Merge compare and free entries
  reg ms_match_any;
  reg [MS_W-1:0] ms_match_idx;
  reg ms_free_any;
  reg [MS_W-1:0] ms_free_idx;
  reg [WT_W-1:0] wt_free_idx;
  reg [WT_CNT_W-1:0] wt_free_cnt;
  reg [RP_W-1:0] rp_free_idx;
  reg [RP_CNT_W-1:0] rp_free_cnt;
  reg rp_ready_any;
  reg [RP_W-1:0] rp_ready_idx;

  always @* begin : b_search
    integer m;
    integer w;
    integer r;

    ms_match_any = 1'b0;
    ms_match_idx = {MS_W{1'b0}};
    ms_free_any  = 1'b0;
    ms_free_idx  = {MS_W{1'b0}};
    for (m = NUM_MSHRS - 1; m >= 0; m = m - 1) begin
      if (ms_valid_q[m] && ms_ctx_q[m] == s3_ctx && ms_vpn_q[m] == s3_vpn) begin
        ms_match_any = 1'b1;
        ms_match_idx = m[MS_W-1:0];
      end
      if (!ms_valid_q[m]) begin
        ms_free_any = 1'b1;
        ms_free_idx = m[MS_W-1:0];
      end
    end

    wt_free_idx = {WT_W{1'b0}};
    wt_free_cnt = {WT_CNT_W{1'b0}};
    for (w = NUM_WAITERS - 1; w >= 0; w = w - 1) begin
      if (!wt_valid_q[w]) begin
        wt_free_idx = w[WT_W-1:0];
        wt_free_cnt = wt_free_cnt + 1'b1;
      end
    end

    rp_free_idx  = {RP_W{1'b0}};
    rp_free_cnt  = {RP_CNT_W{1'b0}};
    rp_ready_any = 1'b0;
    rp_ready_idx = {RP_W{1'b0}};
    for (r = NUM_REPLAYS - 1; r >= 0; r = r - 1) begin
      if (!rp_valid_q[r]) begin
        rp_free_idx = r[RP_W-1:0];
        rp_free_cnt = rp_free_cnt + 1'b1;
      end
      if (rp_valid_q[r] && !rp_busy_q[r]) begin
        rp_ready_any = 1'b1;
        rp_ready_idx = r[RP_W-1:0];
      end
    end
  end

  // Decide the S3 miss
  wire s3_take = s3_valid && s3_miss;
  wire s3_merge = s3_take && ms_match_any;
  wire s3_alloc = s3_take && !ms_match_any && ms_free_any;
  wire s3_park = s3_take && !ms_match_any && !ms_free_any;
  wire s3_attach = s3_merge || s3_alloc;
  wire [MS_W-1:0] s3_attach_idx = ms_match_any ? ms_match_idx : ms_free_idx;

  // Waiters ready for their result
  reg [NUM_WAITERS-1:0] wt_elig;
  reg [NUM_MSHRS-1:0] ms_has_elig;
  reg [NUM_MSHRS-1:0] ms_has_any;
  reg [WT_W-1:0] ms_first_wt[0:NUM_MSHRS-1];
  reg fwd_any;
  reg [WT_W-1:0] fwd_idx;
  reg wt_rec_ok;

  always @* begin : b_elig
    integer m;
    integer w;

    ms_has_elig = {NUM_MSHRS{1'b0}};
    ms_has_any  = {NUM_MSHRS{1'b0}};
    for (m = 0; m < NUM_MSHRS; m = m + 1) ms_first_wt[m] = {WT_W{1'b0}};
    fwd_any = 1'b0;
    fwd_idx = {WT_W{1'b0}};
    for (w = NUM_WAITERS - 1; w >= 0; w = w - 1) begin
      wt_rec_ok = (ms_rec_q[wt_mshr_q[w]][RREC_STATUS_LSB+:STATUS_W] == STATUS_OK);
      wt_elig[w] = wt_valid_q[w] && (ms_state_q[wt_mshr_q[w]] == MST_RESP) &&
          (wt_rec_ok || (wt_acc_q[w] == ms_acc_q[wt_mshr_q[w]] &&
                         wt_user_q[w] == ms_user_q[wt_mshr_q[w]]));
      if (wt_valid_q[w]) begin
        ms_has_any[wt_mshr_q[w]]  = 1'b1;
        ms_first_wt[wt_mshr_q[w]] = w[WT_W-1:0];
      end
      if (wt_elig[w]) begin
        ms_has_elig[wt_mshr_q[w]] = 1'b1;
        fwd_any = 1'b1;
        fwd_idx = w[WT_W-1:0];
      end
    end
  end

  // Entries waiting for their walk
  reg [NUM_MSHRS-1:0] ms_waiting;

  always @* begin : b_waiting
    integer m;

    for (m = 0; m < NUM_MSHRS; m = m + 1) ms_waiting[m] = (ms_state_q[m] == MST_WAIT);
  end

  wire rsp_take = wrsp_valid && ms_waiting[wrsp_mshr[MS_W-1:0]];

  // Accept a walk result under the epoch rule
  wire [MODE_W-1:0] rsp_mode = ms_ctx_q[wrsp_mshr[MS_W-1:0]][CTX_MODE_LSB+:MODE_W];
  wire [VMID_W-1:0] rsp_vmid = ms_ctx_q[wrsp_mshr[MS_W-1:0]][CTX_VMID_LSB+:VMID_W];
  wire [TAGID_W-1:0] rsp_tagid = ms_ctx_q[wrsp_mshr[MS_W-1:0]][CTX_TAGID_LSB+:TAGID_W];
  wire rsp_ok = (wrsp_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_OK);
  wire rsp_covered = pst_inv_covers_tlb(
      batch_desc,
      rsp_mode,
      rsp_vmid,
      rsp_tagid,
      wrsp_rec[RREC_GLOBAL_LSB],
      ms_vpn_q[wrsp_mshr[MS_W-1:0]],
      wrsp_rec[RREC_GSIZE_LSB+:SIZE_W]
  );
  wire rsp_accept = pst_epoch_accept(
      wrsp_rec[RREC_EPOCH_LSB+:EPOCH_W], slice_epoch, batch_single, rsp_covered
  );
  wire rsp_whole = (wrsp_rec[RREC_GSIZE_LSB+:SIZE_W] == wrsp_rec[RREC_SIZE_LSB+:SIZE_W]);

  // Pick the next array write and check it again at the write
  reg fl_any;
  reg [MS_W-1:0] fl_idx;

  always @* begin : b_fill_pick
    integer m;

    fl_any = 1'b0;
    fl_idx = {MS_W{1'b0}};
    for (m = NUM_MSHRS - 1; m >= 0; m = m - 1) begin
      if (ms_fill_q[m]) begin
        fl_any = 1'b1;
        fl_idx = m[MS_W-1:0];
      end
    end
  end

  wire [MODE_W-1:0] fl_mode = ms_ctx_q[fl_idx][CTX_MODE_LSB+:MODE_W];
  wire [VMID_W-1:0] fl_vmid = ms_ctx_q[fl_idx][CTX_VMID_LSB+:VMID_W];
  wire [TAGID_W-1:0] fl_tagid = ms_ctx_q[fl_idx][CTX_TAGID_LSB+:TAGID_W];
  wire [RREC_W-1:0] fl_rec = ms_rec_q[fl_idx];
  wire fl_covered = pst_inv_covers_tlb(
      batch_desc,
      fl_mode,
      fl_vmid,
      fl_tagid,
      fl_rec[RREC_GLOBAL_LSB],
      ms_vpn_q[fl_idx],
      fl_rec[RREC_GSIZE_LSB+:SIZE_W]
  );
  wire fl_accept = pst_epoch_accept(
      fl_rec[RREC_EPOCH_LSB+:EPOCH_W], slice_epoch, batch_single, fl_covered
  );

  // Hold the next array write one cycle ahead of S0. Skip a cycle after a
  // grant, so that the victim is chosen from updated valid bits, and after a
  // broadcast, so that the check above has seen the new epoch.
  reg fl_valid_q;
  reg [MS_W-1:0] fl_idx_q;

  always @(posedge clk or negedge rst_n) begin : b_fill_hold
    if (!rst_n) begin
      fl_valid_q <= 1'b0;
      fl_idx_q   <= {MS_W{1'b0}};
    end else begin
      fl_valid_q <= fl_any && fl_accept && !fill_grant && !bc_valid;
      fl_idx_q   <= fl_idx;
    end
  end

  // Pick the next walk request
  reg wq_any;
  reg [MS_W-1:0] wq_pick;

  always @* begin : b_walk_pick
    integer m;

    wq_any  = 1'b0;
    wq_pick = {MS_W{1'b0}};
    for (m = NUM_MSHRS - 1; m >= 0; m = m - 1) begin
      if (ms_valid_q[m] && ms_state_q[m] == MST_REQ) begin
        wq_any  = 1'b1;
        wq_pick = m[MS_W-1:0];
      end
    end
  end

  wire wq_fire = wq_busy_q && wreq_ready;

  // MSHR control
  always @(posedge clk or negedge rst_n) begin : b_mshr_ctrl
    integer m;

    if (!rst_n) begin
      ms_valid_q <= {NUM_MSHRS{1'b0}};
      ms_fill_q  <= {NUM_MSHRS{1'b0}};
      for (m = 0; m < NUM_MSHRS; m = m + 1) ms_state_q[m] <= MST_REQ;
      wq_busy_q <= 1'b0;
      wq_idx_q  <= {MS_W{1'b0}};
    end else begin
      // Send one walk request at a time
      if (wq_fire) wq_busy_q <= 1'b0;
      else if (!wq_busy_q && wq_any) begin
        wq_busy_q <= 1'b1;
        wq_idx_q  <= wq_pick;
      end

      for (m = 0; m < NUM_MSHRS; m = m + 1) begin
        if (s3_alloc && ms_free_idx == m[MS_W-1:0]) begin
          ms_valid_q[m] <= 1'b1;
          ms_state_q[m] <= MST_REQ;
          ms_fill_q[m]  <= 1'b0;
        end else if (ms_valid_q[m]) begin
          case (ms_state_q[m])
            MST_REQ: begin
              if (wq_fire && wq_idx_q == m[MS_W-1:0]) ms_state_q[m] <= MST_WAIT;
            end
            MST_WAIT: begin
              if (rsp_take && wrsp_mshr[MS_W-1:0] == m[MS_W-1:0]) begin
                // Walk again when the result is already stale here
                if (rsp_ok && !rsp_accept) ms_state_q[m] <= MST_REQ;
                else ms_state_q[m] <= MST_RESP;
                ms_fill_q[m] <= rsp_ok && rsp_accept && rsp_whole;
              end
            end
            default: begin
              if ((fill_grant && fl_idx_q == m[MS_W-1:0]) ||
                  (fl_any && fl_idx == m[MS_W-1:0] && !fl_accept)) begin
                ms_fill_q[m] <= 1'b0;
              end
              if (!ms_fill_q[m] && !ms_has_elig[m]) begin
                if (ms_has_any[m]) ms_state_q[m] <= MST_REQ;
                else if (!(s3_attach && s3_attach_idx == m[MS_W-1:0])) ms_valid_q[m] <= 1'b0;
              end
            end
          endcase
        end
      end
    end
  end

  // MSHR payload, qualified by the valid bits
  always @(posedge clk) begin : b_mshr_payload
    integer m;

    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      if (s3_alloc && ms_free_idx == m[MS_W-1:0]) begin
        ms_ctx_q[m]  <= s3_ctx;
        ms_vpn_q[m]  <= s3_vpn;
        ms_core_q[m] <= s3_core;
        ms_acc_q[m]  <= s3_acc;
        ms_user_q[m] <= s3_user;
      end else if (ms_valid_q[m] && ms_state_q[m] == MST_RESP && !ms_fill_q[m] &&
                   !ms_has_elig[m] && ms_has_any[m]) begin
        // Walk again for the first remaining waiter
        ms_core_q[m] <= wt_core_q[ms_first_wt[m]];
        ms_acc_q[m]  <= wt_acc_q[ms_first_wt[m]];
        ms_user_q[m] <= wt_user_q[ms_first_wt[m]];
      end
      if (rsp_take && wrsp_mshr[MS_W-1:0] == m[MS_W-1:0]) ms_rec_q[m] <= wrsp_rec;
    end
  end

  // Waiter and replay control
  always @(posedge clk or negedge rst_n) begin : b_waiter_ctrl
    if (!rst_n) begin
      wt_valid_q <= {NUM_WAITERS{1'b0}};
      rp_valid_q <= {NUM_REPLAYS{1'b0}};
      rp_busy_q  <= {NUM_REPLAYS{1'b0}};
    end else begin
      if (fwd_grant) wt_valid_q[fwd_idx] <= 1'b0;
      if (s3_attach) wt_valid_q[wt_free_idx] <= 1'b1;

      if (replay_grant) rp_busy_q[rp_ready_idx] <= 1'b1;
      if (s3_valid && s3_replay) begin
        rp_busy_q[s3_rslot] <= 1'b0;
        if (!s3_park) rp_valid_q[s3_rslot] <= 1'b0;
      end else if (s3_park) begin
        rp_valid_q[rp_free_idx] <= 1'b1;
        rp_busy_q[rp_free_idx]  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin : b_waiter_payload
    if (s3_attach) begin
      wt_mshr_q[wt_free_idx] <= s3_attach_idx;
      wt_dest_q[wt_free_idx] <= s3_src;
      wt_mqid_q[wt_free_idx] <= s3_mqid;
      wt_acc_q[wt_free_idx]  <= s3_acc;
      wt_user_q[wt_free_idx] <= s3_user;
      wt_core_q[wt_free_idx] <= s3_core;
    end
    if (s3_park && !s3_replay) rp_req_q[rp_free_idx] <= s3_req;
  end

  // Held translations older than the current epoch
  reg ms_old;

  always @* begin : b_old
    integer m;

    ms_old = 1'b0;
    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      if (ms_valid_q[m] && ms_state_q[m] == MST_RESP &&
          ms_rec_q[m][RREC_STATUS_LSB+:STATUS_W] == STATUS_OK &&
          ms_rec_q[m][RREC_EPOCH_LSB+:EPOCH_W] != slice_epoch) begin
        ms_old = 1'b1;
      end
    end
  end

  // Outputs
  assign wreq_valid = wq_busy_q;
  assign wreq = {
    ms_ctx_q[wq_idx_q],
    ms_core_q[wq_idx_q],
    ms_user_q[wq_idx_q],
    ms_acc_q[wq_idx_q],
    ms_vpn_q[wq_idx_q],
    {(MQ_ID_W - MS_W) {1'b0}},
    wq_idx_q
  };
  assign fill_valid = fl_valid_q;
  assign fill_ctx = ms_ctx_q[fl_idx_q];
  assign fill_vpn = ms_vpn_q[fl_idx_q];
  assign fill_rec = ms_rec_q[fl_idx_q];
  assign fwd_valid = fwd_any;
  assign fwd_dest = wt_dest_q[fwd_idx];
  assign fwd_mqid = wt_mqid_q[fwd_idx];
  assign fwd_rec = ms_rec_q[wt_mshr_q[fwd_idx]];
  assign replay_valid = rp_ready_any && ms_free_any;
  assign replay_req = rp_req_q[rp_ready_idx];
  assign replay_slot = rp_ready_idx;
  assign free_waiters = wt_free_cnt;
  assign free_replays = rp_free_cnt;
  assign old_fill = ms_old;

endmodule
