// L2 slice miss handling

module pst_l2_mshr (
    clk,
    rst_n,
    s3_valid,
    s3_miss,
    s3_replay,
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
    bc_desc,
    fwd_valid,
    fwd_dest,
    fwd_mqid,
    fwd_rec,
    fwd_grant,
    replay_valid,
    replay_req,
    replay_grant,
    free_waiters,
    free_replays,
    park_wait,
    old_fill,
    orphan,
    replay_dead,
    wcancel
);

  parameter NUM_MSHRS = 8;
  parameter NUM_WAITERS = 16;
  parameter NUM_REPLAYS = 4;
  parameter NUM_CORES = 8;

  `include "pst_defs.vh"
  // The shared coverage functions leave some descriptor fields unused
  /* verilator lint_off UNUSEDSIGNAL */
  `include "pst_inv_match.vh"
  `include "pst_access.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  localparam MS_W = $clog2(NUM_MSHRS);
  localparam WT_W = $clog2(NUM_WAITERS);
  localparam WT_CNT_W = $clog2(NUM_WAITERS + 1);
  localparam RP_W = $clog2(NUM_REPLAYS);
  localparam RP_CNT_W = $clog2(NUM_REPLAYS + 1);
  localparam MS_CNT_W = $clog2(NUM_MSHRS + 1);
  localparam [RP_W-1:0] LAST_RP = NUM_REPLAYS[RP_W-1:0] - 1'b1;
  localparam ORPHAN_W = 2 * NUM_CORES * MQ_ENTRIES;
  localparam NUM_IDS = 1 << (TLB_ID_W + MQ_ID_W);

  // MSHR states
  localparam MST_W = 2;
  localparam [MST_W-1:0] MST_REQ = 2'd0;
  localparam [MST_W-1:0] MST_WAIT = 2'd1;
  localparam [MST_W-1:0] MST_RESP = 2'd2;

  // Answer of a dead waiter
  localparam [RREC_W-1:0] CANCEL_REC = {{(RREC_W - STATUS_W) {1'b0}}, STATUS_CANCELLED};

  input clk;
  input rst_n;

  input s3_valid;
  input s3_miss;
  input s3_replay;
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
  input [INVD_W-1:0] bc_desc;

  output fwd_valid;
  output [TLB_ID_W-1:0] fwd_dest;
  output [MQ_ID_W-1:0] fwd_mqid;
  output [RREC_W-1:0] fwd_rec;
  input fwd_grant;

  output replay_valid;
  output [SREQ_W-1:0] replay_req;
  input replay_grant;

  output [WT_CNT_W-1:0] free_waiters;
  output [RP_CNT_W-1:0] free_replays;
  output park_wait;
  output old_fill;

  input [ORPHAN_W-1:0] orphan;
  output replay_dead;
  output [NUM_MSHRS-1:0] wcancel;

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
  reg [NUM_MSHRS-1:0] ms_open_q;
  reg [NUM_MSHRS-1:0] ms_nofill_q;
  reg [NUM_MSHRS-1:0] ms_mark_q;
  reg [NUM_MSHRS-1:0] ms_cancel_q;
  reg [NUM_MSHRS-1:0] ms_wcancel_q;
  reg [1:0] ms_settle_q[0:NUM_MSHRS-1];

  // Waiting requesters
  reg [NUM_WAITERS-1:0] wt_valid_q;
  reg [MS_W-1:0] wt_mshr_q[0:NUM_WAITERS-1];
  reg [TLB_ID_W-1:0] wt_dest_q[0:NUM_WAITERS-1];
  reg [MQ_ID_W-1:0] wt_mqid_q[0:NUM_WAITERS-1];
  reg [ACC_W-1:0] wt_acc_q[0:NUM_WAITERS-1];
  reg [NUM_WAITERS-1:0] wt_user_q;
  reg [CORE_W-1:0] wt_core_q[0:NUM_WAITERS-1];

  // Park queue in arrival order, head replaying when rp_busy_q is set
  reg [RP_W-1:0] rp_head_q;
  reg [RP_W-1:0] rp_tail_q;
  reg [RP_CNT_W-1:0] rp_count_q;
  reg rp_busy_q;
  reg [SREQ_W-1:0] rp_req_q[0:NUM_REPLAYS-1];
  reg [NUM_REPLAYS-1:0] rp_mark_q;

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
  wire s3_mark = s3_mreq[MREQ_MARK_LSB];

  // Widen the orphan bits to every source and miss-queue ID
  reg [NUM_IDS-1:0] orphan_all;

  always @* begin : b_orphan_all
    orphan_all = {NUM_IDS{1'b0}};
    orphan_all[ORPHAN_W-1:0] = orphan;
  end

  // Find the dead waiters
  reg [NUM_WAITERS-1:0] wt_dead;

  always @* begin : b_wt_dead
    integer w;

    for (w = 0; w < NUM_WAITERS; w = w + 1) begin
      wt_dead[w] = wt_valid_q[w] && orphan_all[{wt_dest_q[w], wt_mqid_q[w]}];
    end
  end

  // Compare the descriptor with every MSHR and park entry
  reg [  NUM_MSHRS-1:0] ms_mark_hit;
  reg [NUM_REPLAYS-1:0] rp_mark_hit;

  always @* begin : b_mark_hit
    integer m;
    integer r;

    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      ms_mark_hit[m] = bc_valid && pst_inv_marks_ctx(bc_desc, ms_ctx_q[m]);
    end
    for (r = 0; r < NUM_REPLAYS; r = r + 1) begin
      rp_mark_hit[r] = bc_valid &&
          pst_inv_marks_ctx(bc_desc, rp_req_q[r][SREQ_MREQ_LSB+MREQ_CTX_LSB+:CTX_W]);
    end
  end

  // Permission check of a held translation
  function automatic rec_allows;
    input [RREC_W-1:0] rec;
    input [ACC_W-1:0] acc;
    input user;
    begin
      rec_allows = perm_ok(acc, user, rec[RREC_PERM_LSB+:PERM_W], rec[RREC_DIRTY_LSB]);
    end
  endfunction

  // Fill window, from an accepted whole translation until two cycles after
  // its write, and entries that may still write the array
  reg [NUM_MSHRS-1:0] ms_window;
  reg [NUM_MSHRS-1:0] ms_join_ok;
  reg [NUM_MSHRS-1:0] ms_writer;

  // A miss joins a window only while the held record carries the current
  // epoch and no broadcast is in this cycle. The L1 would drop an older
  // record and send the miss again, which could join the same record again.
  always @* begin : b_window
    integer m;

    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      ms_window[m] = ms_fill_q[m] || (ms_settle_q[m] != 2'd0);
      ms_join_ok[m] = ms_window[m] && !bc_valid && !ms_cancel_q[m] &&
          ms_rec_q[m][RREC_EPOCH_LSB+:EPOCH_W] == slice_epoch;
      // A marked entry writes nothing more, but a page that it wrote before
      // the mark counts until its window ends
      ms_writer[m] = ms_valid_q[m] && !ms_nofill_q[m] && (ms_settle_q[m] != 2'd0 ||
          (!ms_mark_q[m] && !ms_cancel_q[m] && !(ms_state_q[m] == MST_RESP && !ms_window[m] &&
                              ms_rec_q[m][RREC_STATUS_LSB+:STATUS_W] == STATUS_OK)));
    end
  end

  // Merge compare and free entries
  reg ms_match_any;
  reg [MS_W-1:0] ms_match_idx;
  reg ms_free_any;
  reg [MS_W-1:0] ms_free_idx;
  reg [MS_CNT_W-1:0] ms_free_cnt;
  reg [WT_W-1:0] wt_free_idx;
  reg ms_tag_any_writer;
  reg ms_key_wait;

  // A miss joins an open entry of its key, or one in its fill window whose
  // translation passes the miss's permission check. Joining in the window
  // keeps a second walk from writing the page into another way. A new entry
  // is no-fill while another entry of its L2 tag may still write. The tag
  // leaves out the stage-2 root, so keys that differ only in that root would
  // otherwise write the page twice. A marked miss joins nothing, so that its
  // result is never written, and waits out a window that would take it.
  always @* begin : b_search
    integer m;
    integer w;
    reg tag_eq;
    reg key_eq;
    reg key_allows;

    ms_match_any = 1'b0;
    ms_match_idx = {MS_W{1'b0}};
    ms_free_any = 1'b0;
    ms_free_idx = {MS_W{1'b0}};
    ms_free_cnt = {MS_CNT_W{1'b0}};
    ms_tag_any_writer = 1'b0;
    ms_key_wait = 1'b0;
    for (m = NUM_MSHRS - 1; m >= 0; m = m - 1) begin
      tag_eq = ms_valid_q[m] && ms_vpn_q[m] == s3_vpn &&
          ms_ctx_q[m][CTX_S2ROOT_LSB-1:0] == s3_ctx[CTX_S2ROOT_LSB-1:0];
      key_eq = tag_eq && ms_ctx_q[m][CTX_S2ROOT_LSB+:PN_W] == s3_ctx[CTX_S2ROOT_LSB+:PN_W];
      key_allows = key_eq && ms_window[m] && rec_allows(ms_rec_q[m], s3_acc, s3_user);
      if (!s3_mark && ((key_eq && ms_open_q[m]) || (key_allows && ms_join_ok[m]))) begin
        ms_match_any = 1'b1;
        ms_match_idx = m[MS_W-1:0];
      end
      if (tag_eq && ms_writer[m]) ms_tag_any_writer = 1'b1;
      if (key_allows && (s3_mark || !ms_join_ok[m])) ms_key_wait = 1'b1;
      if (!ms_valid_q[m]) begin
        ms_free_any = 1'b1;
        ms_free_idx = m[MS_W-1:0];
        ms_free_cnt = ms_free_cnt + 1'b1;
      end
    end

    wt_free_idx = {WT_W{1'b0}};
    for (w = NUM_WAITERS - 1; w >= 0; w = w - 1) begin
      if (!wt_valid_q[w]) wt_free_idx = w[WT_W-1:0];
    end
  end

  // Decide the S3 miss. MSHRs are kept for the parked misses by count, so a
  // new miss allocates only when more are free than misses are parked.
  wire rp_any = (rp_count_q != {RP_CNT_W{1'b0}});
  wire rp_room = {{(MS_CNT_W > RP_CNT_W ? MS_CNT_W - RP_CNT_W : 0) {1'b0}}, rp_count_q} < ms_free_cnt;
  wire s3_take = s3_valid && s3_miss;
  wire s3_merge = s3_take && ms_match_any;
  // A miss that its key's fill window would answer, but for a broadcast since
  // the result, parks until the window closes instead of walking again. It
  // then hits the written entry, or walks if the write was dropped.
  wire s3_alloc = s3_take && !ms_match_any && !ms_key_wait && ms_free_any && (s3_replay || rp_room);
  wire s3_park = s3_take && !ms_match_any && !s3_alloc;
  wire s3_attach = s3_merge || s3_alloc;
  wire [MS_W-1:0] s3_attach_idx = ms_match_any ? ms_match_idx : ms_free_idx;

  // Waiters ready for their result
  reg [NUM_WAITERS-1:0] wt_elig;
  reg [NUM_MSHRS-1:0] ms_has_elig;
  reg [NUM_MSHRS-1:0] ms_has_any;
  reg [NUM_MSHRS-1:0] ms_has_live;
  reg [WT_W-1:0] ms_first_wt[0:NUM_MSHRS-1];
  reg wt_rec_ok;

  always @* begin : b_elig
    integer m;
    integer w;

    ms_has_elig = {NUM_MSHRS{1'b0}};
    ms_has_any  = {NUM_MSHRS{1'b0}};
    ms_has_live = {NUM_MSHRS{1'b0}};
    for (m = 0; m < NUM_MSHRS; m = m + 1) ms_first_wt[m] = {WT_W{1'b0}};
    for (w = NUM_WAITERS - 1; w >= 0; w = w - 1) begin
      wt_rec_ok = (ms_rec_q[wt_mshr_q[w]][RREC_STATUS_LSB+:STATUS_W] == STATUS_OK);
      // A dead waiter and every waiter of a cancelled entry take any result
      wt_elig[w] = wt_valid_q[w] && (ms_state_q[wt_mshr_q[w]] == MST_RESP) &&
          (wt_rec_ok || wt_dead[w] || ms_cancel_q[wt_mshr_q[w]] ||
           (wt_acc_q[w] == ms_acc_q[wt_mshr_q[w]] && wt_user_q[w] == ms_user_q[wt_mshr_q[w]]));
      if (wt_valid_q[w]) begin
        ms_has_any[wt_mshr_q[w]]  = 1'b1;
        ms_first_wt[wt_mshr_q[w]] = w[WT_W-1:0];
      end
      if (wt_valid_q[w] && !wt_dead[w]) ms_has_live[wt_mshr_q[w]] = 1'b1;
      if (wt_elig[w]) ms_has_elig[wt_mshr_q[w]] = 1'b1;
    end
  end

  // Cancel an entry whose waiters are all dead. A live miss that merges in
  // the same cycle wins, and the entry is closed to merges from the next one.
  reg [NUM_MSHRS-1:0] ms_cancel_now;

  always @* begin : b_cancel
    integer m;

    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      ms_cancel_now[m] = ms_valid_q[m] && !ms_cancel_q[m] && ms_has_any[m] && !ms_has_live[m] &&
          !(s3_merge && ms_match_idx == m[MS_W-1:0]);
    end
  end

  // Forward register, loaded one cycle ahead of the return port
  reg fwd_valid_q;
  reg [WT_W-1:0] fwd_idx_q;
  reg [TLB_ID_W-1:0] fwd_dest_q;
  reg [MQ_ID_W-1:0] fwd_mqid_q;

  // Pick the next waiter round robin, skipping the one forwarded now. An
  // eligible waiter stays eligible until it is forwarded, so the pick can be
  // registered.
  reg [NUM_WAITERS-1:0] fwd_req;
  wire fwd_any;
  wire [WT_W-1:0] fwd_next_idx;

  always @* begin : b_fwd_req
    integer w;

    for (w = 0; w < NUM_WAITERS; w = w + 1) begin
      fwd_req[w] = wt_elig[w] && !(fwd_grant && fwd_idx_q == w[WT_W-1:0]);
    end
  end

  pst_rr_arb #(
      .N(NUM_WAITERS)
  ) u_fwd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(fwd_req),
      .advance(fwd_grant),
      .advance_idx(fwd_idx_q),
      .any(fwd_any),
      .pick(fwd_next_idx)
  );

  always @(posedge clk or negedge rst_n) begin : b_fwd_reg
    if (!rst_n) begin
      fwd_valid_q <= 1'b0;
      fwd_idx_q   <= {WT_W{1'b0}};
    end else begin
      fwd_valid_q <= fwd_any;
      fwd_idx_q   <= fwd_next_idx;
    end
  end

  always @(posedge clk) begin : b_fwd_payload
    fwd_dest_q <= wt_dest_q[fwd_next_idx];
    fwd_mqid_q <= wt_mqid_q[fwd_next_idx];
  end

  // Entries waiting for their walk, and entries between a walk request and
  // its result, which the bound assertions read
  reg [NUM_MSHRS-1:0] ms_waiting;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [NUM_MSHRS-1:0] ms_walking;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin : b_waiting
    integer m;

    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      ms_waiting[m] = (ms_state_q[m] == MST_WAIT);
      ms_walking[m] = ms_valid_q[m] && (ms_state_q[m] != MST_RESP);
    end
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
  wire rsp_ao = wrsp_rec[RREC_AO_LSB];

  // Pick the next array write round robin and check it again at the write
  reg fl_valid_q;
  reg [MS_W-1:0] fl_idx_q;
  wire fl_any;
  wire [MS_W-1:0] fl_idx;

  pst_rr_arb #(
      .N(NUM_MSHRS)
  ) u_fill_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ms_fill_q),
      .advance(fill_grant),
      .advance_idx(fl_idx_q),
      .any(fl_any),
      .pick(fl_idx)
  );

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
  always @(posedge clk or negedge rst_n) begin : b_fill_hold
    if (!rst_n) begin
      fl_valid_q <= 1'b0;
      fl_idx_q   <= {MS_W{1'b0}};
    end else begin
      fl_valid_q <= fl_any && fl_accept && !fill_grant && !bc_valid && !ms_cancel_now[fl_idx];
      fl_idx_q   <= fl_idx;
    end
  end

  // Pick the next walk request round robin
  reg [NUM_MSHRS-1:0] wq_req;
  wire wq_any;
  wire [MS_W-1:0] wq_pick;

  always @* begin : b_walk_req
    integer m;

    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      wq_req[m] = ms_valid_q[m] && ms_state_q[m] == MST_REQ;
    end
  end

  // The register does not take an entry that cancels in this cycle
  wire wq_load = !wq_busy_q && wq_any && !ms_cancel_now[wq_pick];

  pst_rr_arb #(
      .N(NUM_MSHRS)
  ) u_walk_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(wq_req),
      .advance(wq_load),
      .advance_idx(wq_pick),
      .any(wq_any),
      .pick(wq_pick)
  );

  wire wq_fire = wq_busy_q && wreq_ready;

  // Withdraw a walk request that the walker has not taken
  wire wq_withdraw = wq_busy_q && !wreq_ready && ms_cancel_now[wq_idx_q];

  // Entries whose result is passed on and that can be released or walk again
  reg [NUM_MSHRS-1:0] ms_done;

  always @* begin : b_done
    integer m;

    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      ms_done[m] = !ms_fill_q[m] && ms_settle_q[m] == 2'd0 && !ms_has_elig[m];
    end
  end

  // MSHR control
  always @(posedge clk or negedge rst_n) begin : b_mshr_ctrl
    integer m;

    if (!rst_n) begin
      ms_valid_q <= {NUM_MSHRS{1'b0}};
      ms_fill_q <= {NUM_MSHRS{1'b0}};
      ms_open_q <= {NUM_MSHRS{1'b0}};
      ms_nofill_q <= {NUM_MSHRS{1'b0}};
      ms_mark_q <= {NUM_MSHRS{1'b0}};
      ms_cancel_q <= {NUM_MSHRS{1'b0}};
      ms_wcancel_q <= {NUM_MSHRS{1'b0}};
      for (m = 0; m < NUM_MSHRS; m = m + 1) begin
        ms_state_q[m]  <= MST_REQ;
        ms_settle_q[m] <= 2'd0;
      end
      wq_busy_q <= 1'b0;
      wq_idx_q  <= {MS_W{1'b0}};
    end else begin
      // Send one walk request at a time
      if (wq_fire || wq_withdraw) wq_busy_q <= 1'b0;
      else if (wq_load) begin
        wq_busy_q <= 1'b1;
        wq_idx_q  <= wq_pick;
      end

      for (m = 0; m < NUM_MSHRS; m = m + 1) begin
        // Count down the two cycles after a write, in which lookups that read
        // the set before it can still reach S3
        if (fill_grant && fl_idx_q == m[MS_W-1:0]) ms_settle_q[m] <= 2'd2;
        else if (ms_settle_q[m] != 2'd0) ms_settle_q[m] <= ms_settle_q[m] - 2'd1;

        if (s3_alloc && ms_free_idx == m[MS_W-1:0]) begin
          ms_valid_q[m] <= 1'b1;
          ms_state_q[m] <= MST_REQ;
          ms_fill_q[m] <= 1'b0;
          ms_open_q[m] <= !s3_mark;
          ms_nofill_q[m] <= ms_tag_any_writer;
          ms_mark_q[m] <= s3_mark;
          ms_cancel_q[m] <= 1'b0;
          ms_wcancel_q[m] <= 1'b0;
        end else if (ms_valid_q[m]) begin
          case (ms_state_q[m])
            MST_REQ: begin
              if (wq_fire && wq_idx_q == m[MS_W-1:0]) ms_state_q[m] <= MST_WAIT;
            end
            MST_WAIT: begin
              if (rsp_take && wrsp_mshr[MS_W-1:0] == m[MS_W-1:0]) begin
                // Close the entry to merges on an accepted result, so that it
                // walks at most once per access type and privilege of the
                // waiters it holds. A stale result walks again still open.
                // A cancelled entry takes any result as its last.
                if (rsp_ok && !rsp_accept && !ms_cancel_q[m] && !ms_cancel_now[m])
                  ms_state_q[m] <= MST_REQ;
                else begin
                  ms_state_q[m] <= MST_RESP;
                  ms_open_q[m]  <= 1'b0;
                end
                ms_fill_q[m] <= rsp_ok && rsp_accept && rsp_whole && !ms_nofill_q[m] && !rsp_ao &&
                    !ms_mark_q[m] && !ms_cancel_q[m] && !ms_cancel_now[m];
              end
            end
            default: begin
              if ((fill_grant && fl_idx_q == m[MS_W-1:0]) ||
                  (fl_any && fl_idx == m[MS_W-1:0] && !fl_accept)) begin
                ms_fill_q[m] <= 1'b0;
              end
              if (ms_done[m]) begin
                if (ms_has_any[m]) ms_state_q[m] <= MST_REQ;
                else if (!(s3_attach && s3_attach_idx == m[MS_W-1:0])) begin
                  ms_valid_q[m]   <= 1'b0;
                  ms_cancel_q[m]  <= 1'b0;
                  ms_wcancel_q[m] <= 1'b0;
                end
              end
            end
          endcase

          // Mark the entry and close it to merges and to its array write
          if (ms_mark_hit[m] || (rsp_take && wrsp_mshr[MS_W-1:0] == m[MS_W-1:0] && rsp_ao)) begin
            ms_mark_q[m] <= 1'b1;
            ms_open_q[m] <= 1'b0;
            ms_fill_q[m] <= 1'b0;
          end

          // Cancel the entry. A walk request that the walker has not taken is
          // withdrawn, and an accepted walk is cancelled at the walker until
          // its result arrives.
          if (ms_cancel_now[m]) begin
            ms_cancel_q[m] <= 1'b1;
            ms_open_q[m]   <= 1'b0;
            ms_fill_q[m]   <= 1'b0;
            if (ms_state_q[m] == MST_REQ && !(wq_fire && wq_idx_q == m[MS_W-1:0])) begin
              ms_state_q[m] <= MST_RESP;
            end
            if ((ms_state_q[m] == MST_REQ && wq_fire && wq_idx_q == m[MS_W-1:0]) ||
                (ms_state_q[m] == MST_WAIT && !(rsp_take && wrsp_mshr[MS_W-1:0] == m[MS_W-1:0]))) begin
              ms_wcancel_q[m] <= 1'b1;
            end
          end
        end
      end
    end
  end

  wire [NUM_MSHRS-1:0] ms_withdraw;

  genvar g;

  generate
    for (g = 0; g < NUM_MSHRS; g = g + 1) begin : g_withdraw
      assign ms_withdraw[g] = ms_cancel_now[g] && ms_state_q[g] == MST_REQ &&
          !(wq_fire && wq_idx_q == g[MS_W-1:0]);
    end
  endgenerate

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
      end else if (ms_valid_q[m] && ms_state_q[m] == MST_RESP && ms_done[m] && ms_has_any[m]) begin
        // Walk again for the first remaining waiter
        ms_core_q[m] <= wt_core_q[ms_first_wt[m]];
        ms_acc_q[m]  <= wt_acc_q[ms_first_wt[m]];
        ms_user_q[m] <= wt_user_q[ms_first_wt[m]];
      end
      if (rsp_take && wrsp_mshr[MS_W-1:0] == m[MS_W-1:0]) ms_rec_q[m] <= wrsp_rec;
      else if (ms_withdraw[m]) ms_rec_q[m] <= CANCEL_REC;
    end
  end

  // Waiter control. The free count is kept in a counter rather than summed
  // from the valid bits, because the slice's S0 admission waits for it.
  reg [WT_CNT_W-1:0] wt_free_cnt_q;

  always @(posedge clk or negedge rst_n) begin : b_waiter_ctrl
    if (!rst_n) begin
      wt_valid_q <= {NUM_WAITERS{1'b0}};
      wt_free_cnt_q <= NUM_WAITERS[WT_CNT_W-1:0];
    end else begin
      if (fwd_grant) wt_valid_q[fwd_idx_q] <= 1'b0;
      if (s3_attach) wt_valid_q[wt_free_idx] <= 1'b1;
      wt_free_cnt_q <= wt_free_cnt_q + {{(WT_CNT_W - 1) {1'b0}}, fwd_grant}
          - {{(WT_CNT_W - 1) {1'b0}}, s3_attach};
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
  end

  // Park queue. The head leaves when its replay reaches S3, unless it found
  // no MSHR after all, in which case it stays at the head and replays again.
  wire rp_pop = s3_valid && s3_replay && !s3_park;
  wire rp_push = s3_park && !s3_replay;

  always @(posedge clk or negedge rst_n) begin : b_park_ctrl
    if (!rst_n) begin
      rp_head_q  <= {RP_W{1'b0}};
      rp_tail_q  <= {RP_W{1'b0}};
      rp_count_q <= {RP_CNT_W{1'b0}};
      rp_busy_q  <= 1'b0;
      rp_mark_q  <= {NUM_REPLAYS{1'b0}};
    end else begin
      rp_mark_q <= rp_mark_q | rp_mark_hit;
      if (rp_push) rp_mark_q[rp_tail_q] <= s3_mark;
      if (replay_grant) rp_busy_q <= 1'b1;
      if (s3_valid && s3_replay) rp_busy_q <= 1'b0;
      if (rp_pop) begin
        if (rp_head_q == LAST_RP) rp_head_q <= {RP_W{1'b0}};
        else rp_head_q <= rp_head_q + 1'b1;
      end
      if (rp_push) begin
        if (rp_tail_q == LAST_RP) rp_tail_q <= {RP_W{1'b0}};
        else rp_tail_q <= rp_tail_q + 1'b1;
      end
      rp_count_q <= rp_count_q + {{(RP_CNT_W - 1) {1'b0}}, rp_push}
          - {{(RP_CNT_W - 1) {1'b0}}, rp_pop};
    end
  end

  always @(posedge clk) begin : b_park_payload
    if (rp_push) rp_req_q[rp_tail_q] <= s3_req;
  end

  // Find an MSHR that takes the head, registered off the S0 path. A stale
  // answer only delays the head, or makes its replay find no MSHR at S3, and
  // then the head stays and replays again.
  wire [SREQ_W-1:0] rp_head_req = rp_req_q[rp_head_q];
  wire [CTX_W-1:0] rp_head_ctx = rp_head_req[SREQ_MREQ_LSB+MREQ_CTX_LSB+:CTX_W];
  wire [PN_W-1:0] rp_head_vpn = rp_head_req[SREQ_MREQ_LSB+MREQ_VPN_LSB+:PN_W];
  wire [ACC_W-1:0] rp_head_acc = rp_head_req[SREQ_MREQ_LSB+MREQ_ACC_LSB+:ACC_W];
  wire rp_head_user = rp_head_req[SREQ_MREQ_LSB+MREQ_USER_LSB];
  wire rp_head_mark = rp_mark_q[rp_head_q];
  reg rp_head_match;
  reg rp_head_match_q;

  always @* begin : b_head_match
    integer m;

    rp_head_match = 1'b0;
    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      if (!rp_head_mark && ms_valid_q[m] && ms_ctx_q[m] == rp_head_ctx &&
          ms_vpn_q[m] == rp_head_vpn &&
          (ms_open_q[m] ||
           (ms_join_ok[m] && rec_allows(
              ms_rec_q[m], rp_head_acc, rp_head_user
          )))) begin
        rp_head_match = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_head_match_reg
    if (!rst_n) rp_head_match_q <= 1'b0;
    else rp_head_match_q <= rp_any && rp_head_match;
  end

  // Register a dead head. The flag is dropped with the pop, so that it never
  // names the next head.
  wire [TLB_ID_W-1:0] rp_head_src = rp_head_req[SREQ_SRC_LSB+:TLB_ID_W];
  wire [MQ_ID_W-1:0] rp_head_mqid = rp_head_req[SREQ_MREQ_LSB+MREQ_MQID_LSB+:MQ_ID_W];
  reg rp_head_dead_q;

  always @(posedge clk or negedge rst_n) begin : b_head_dead_reg
    if (!rst_n) rp_head_dead_q <= 1'b0;
    else rp_head_dead_q <= rp_any && !rp_pop && orphan_all[{rp_head_src, rp_head_mqid}];
  end

  // Held translations older than the current epoch
  reg ms_old;

  always @* begin : b_old
    integer m;

    ms_old = 1'b0;
    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      if (ms_valid_q[m] && ms_state_q[m] == MST_RESP && !ms_cancel_q[m] &&
          ms_rec_q[m][RREC_STATUS_LSB+:STATUS_W] == STATUS_OK &&
          ms_rec_q[m][RREC_EPOCH_LSB+:EPOCH_W] != slice_epoch) begin
        ms_old = 1'b1;
      end
    end
  end

  // Outputs
  assign wreq_valid = wq_busy_q;
  assign wreq = {
    ms_mark_q[wq_idx_q] || ms_mark_hit[wq_idx_q],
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
  assign fwd_valid = fwd_valid_q;
  assign fwd_dest = fwd_dest_q;
  assign fwd_mqid = fwd_mqid_q;
  assign fwd_rec = (orphan_all[{fwd_dest_q, fwd_mqid_q}] || ms_cancel_q[wt_mshr_q[fwd_idx_q]]) ?
      CANCEL_REC : ms_rec_q[wt_mshr_q[fwd_idx_q]] |
      ({{(RREC_W - 1) {1'b0}}, ms_mark_q[wt_mshr_q[fwd_idx_q]]} << RREC_AO_LSB);
  assign replay_valid = rp_any && !rp_busy_q && (ms_free_any || rp_head_match_q || rp_head_dead_q);
  assign replay_dead = rp_head_dead_q;
  assign wcancel = ms_wcancel_q;
  assign replay_req = rp_head_req |
      ({{(SREQ_W - 1) {1'b0}}, rp_head_mark} << (SREQ_MREQ_LSB + MREQ_MARK_LSB));
  assign free_waiters = wt_free_cnt_q;
  assign free_replays = NUM_REPLAYS[RP_CNT_W-1:0] - rp_count_q;
  assign park_wait = rp_any;
  assign old_fill = ms_old;

endmodule
