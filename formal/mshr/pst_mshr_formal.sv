// Slice miss handling proof harness

module pst_mshr_formal (
    clk,
    rst_n,
    new_s0,
    new_src,
    new_mqid,
    new_acc,
    new_user,
    new_core,
    new_ctx,
    new_vpn,
    new_mark,
    s3_hit,
    replay_grant,
    wreq_ready,
    wrsp_valid,
    wrsp_mshr,
    wrsp_status,
    wrsp_size,
    wrsp_gsize,
    wrsp_global,
    wrsp_epoch,
    slice_epoch,
    batch_single,
    batch_desc_in,
    fill_grant,
    bc_valid,
    fwd_grant,
    trk_src,
    trk_mqid,
    s0_busy,
    orphan_in
);

  localparam NUM_MSHRS = 2;
  localparam NUM_WAITERS = 2;
  localparam NUM_REPLAYS = 2;
  localparam NUM_CORES = 1;

  `include "pst_defs.vh"

  localparam WT_CNT_W = $clog2(NUM_WAITERS + 1);
  localparam RP_CNT_W = $clog2(NUM_REPLAYS + 1);

  // Request fields that the harness keeps free: source, ID, access, core
  // and one bit each of the context and the VPN, so that keys can be equal
  // or differ
  localparam P_W = TLB_ID_W + MQ_ID_W + ACC_W + 1 + CORE_W + 2;

  input clk;
  input rst_n;
  input new_s0;
  input [TLB_ID_W-1:0] new_src;
  input [MQ_ID_W-1:0] new_mqid;
  input [ACC_W-1:0] new_acc;
  input new_user;
  input [CORE_W-1:0] new_core;
  input new_ctx;
  input new_vpn;
  input new_mark;
  input s3_hit;
  input replay_grant;
  input wreq_ready;
  input wrsp_valid;
  input [MSHR_ID_W-1:0] wrsp_mshr;
  input [STATUS_W-1:0] wrsp_status;
  input [SIZE_W-1:0] wrsp_size;
  input [SIZE_W-1:0] wrsp_gsize;
  input wrsp_global;
  input [EPOCH_W-1:0] wrsp_epoch;
  input [EPOCH_W-1:0] slice_epoch;
  input batch_single;
  input [INVD_W-1:0] batch_desc_in;
  input fill_grant;
  input bc_valid;
  input fwd_grant;
  input [TLB_ID_W-1:0] trk_src;
  input [MQ_ID_W-1:0] trk_mqid;
  input s0_busy;
  input [2*NUM_CORES*MQ_ENTRIES-1:0] orphan_in;

  // Build a request from its free fields and take it apart again
  function automatic [SREQ_W-1:0] make_req;
    input [P_W-1:0] fields;
    input mark;
    reg [CTX_W-1:0] ctx;
    reg [ PN_W-1:0] vpn;
    begin
      ctx = {CTX_W{1'b0}};
      ctx[CTX_VMID_LSB] = fields[1];
      vpn = {{(PN_W - 1) {1'b0}}, fields[0]};
      make_req = {
        fields[P_W-1-:TLB_ID_W],
        mark,
        ctx,
        fields[2+:CORE_W],
        fields[2+CORE_W],
        fields[3+CORE_W+:ACC_W],
        vpn,
        fields[3+CORE_W+ACC_W+:MQ_ID_W]
      };
    end
  endfunction

  function automatic [P_W-1:0] req_fields;
    input [SREQ_W-1:0] req;
    begin
      req_fields = {
        req[SREQ_SRC_LSB+:TLB_ID_W],
        req[MREQ_MQID_LSB+:MQ_ID_W],
        req[MREQ_ACC_LSB+:ACC_W],
        req[MREQ_USER_LSB],
        req[MREQ_CORE_LSB+:CORE_W],
        req[MREQ_CTX_LSB+CTX_VMID_LSB],
        req[MREQ_VPN_LSB]
      };
    end
  endfunction

  // Field positions in the compact form
  localparam F_SRC = P_W - TLB_ID_W;
  localparam F_MQID = F_SRC - MQ_ID_W;
  localparam F_ACC = F_MQID - ACC_W;
  localparam F_USER = F_ACC - 1;
  localparam F_KEY = 0;

  // Keep the descriptor's type and the key bits that requests can vary
  localparam [INVD_W-1:0] DESC_MASK = ({{(INVD_W - 1) {1'b0}}, 1'b1} << INVD_VMID_LSB) |
      ({{(INVD_W - 1) {1'b0}}, 1'b1} << INVD_TAGID_LSB) |
      ({{(INVD_W - 1) {1'b0}}, 1'b1} << INVD_PAGE_LSB) | {{(INVD_W - INV_TYPE_W) {1'b0}}, {INV_TYPE_W{1'b1}}};

  // Tie the IDs, the context bit, the epoch and the descriptor to zero for
  // the bound, which reads none of them. Two keys still differ in the VPN.
`ifdef FORMAL_BOUND
  localparam VARY = 1'b0;
`else
  localparam VARY = 1'b1;
`endif
  wire [INVD_W-1:0] batch_desc = batch_desc_in & DESC_MASK & {INVD_W{VARY}};
  wire [EPOCH_W-1:0] epoch = slice_epoch & {EPOCH_W{VARY}};

  // Orphan bits as the slice registered them, free but for the environment
  // rule on the tracked request below
  wire [2*NUM_CORES*MQ_ENTRIES-1:0] orphan = orphan_in & {(2 * NUM_CORES * MQ_ENTRIES) {VARY}};

  function automatic fields_dead;
    input [P_W-1:0] fields;
    begin
      fields_dead = orphan[{fields[F_SRC], fields[F_MQID+:MQ_ID_W]}];
    end
  endfunction

  // Vary one bit each of the source and the ID, which is enough to tell the
  // tracked request from others, because the MSHRs only store and return them
  wire [P_W-1:0] new_fields = {
    {(TLB_ID_W - 1) {1'b0}},
    new_src[0] & VARY,
    {(MQ_ID_W - 1) {1'b0}},
    new_mqid[0] & VARY,
    new_acc,
    new_user,
    {CORE_W{1'b0}},
    new_ctx & VARY,
    new_vpn
  };

  // Slice pipeline, S0 to S3
  reg [3:1] pipe_valid_q;
  reg [3:1] pipe_replay_q;
  reg [P_W-1:0] pipe_fields_q[1:3];
  reg [3:1] pipe_mark_q;
  reg [3:1] pipe_dead_q;

  // A dead lookup is answered at S2, as the slice answers it
  wire s2_dead = pipe_valid_q[2] && (pipe_dead_q[2] || fields_dead(pipe_fields_q[2]));
  wire s3_valid = pipe_valid_q[3];
  wire s3_replay = pipe_replay_q[3];
  wire s3_miss = !s3_hit && !pipe_dead_q[3];
  wire [SREQ_W-1:0] s3_req = make_req(pipe_fields_q[3], pipe_mark_q[3]);

  wire wreq_valid;
  wire [WREQ_W-1:0] wreq;
  wire [RREC_W-1:0] wrsp_rec;
  wire fill_valid;
  wire [CTX_W-1:0] fill_ctx;
  wire [PN_W-1:0] fill_vpn;
  wire [RREC_W-1:0] fill_rec;
  wire fwd_valid;
  wire [TLB_ID_W-1:0] fwd_dest;
  wire [MQ_ID_W-1:0] fwd_mqid;
  wire [RREC_W-1:0] fwd_rec;
  wire replay_valid;
  wire [SREQ_W-1:0] replay_req;
  wire [WT_CNT_W-1:0] free_waiters;
  wire [RP_CNT_W-1:0] free_replays;
  wire park_wait;
  wire old_fill;
  wire replay_dead;
  wire [NUM_MSHRS-1:0] wcancel;

  pst_l2_mshr #(
      .NUM_MSHRS  (NUM_MSHRS),
      .NUM_WAITERS(NUM_WAITERS),
      .NUM_REPLAYS(NUM_REPLAYS),
      .NUM_CORES  (NUM_CORES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s3_valid(s3_valid),
      .s3_miss(s3_miss),
      .s3_replay(s3_replay),
      .s3_req(s3_req),
      .wreq_valid(wreq_valid),
      .wreq_ready(wreq_ready),
      .wreq(wreq),
      .wrsp_valid(wrsp_valid),
      .wrsp_mshr(wrsp_mshr),
      .wrsp_rec(wrsp_rec),
      .slice_epoch(epoch),
      .batch_single(batch_single),
      .batch_desc(batch_desc),
      .fill_valid(fill_valid),
      .fill_ctx(fill_ctx),
      .fill_vpn(fill_vpn),
      .fill_rec(fill_rec),
      .fill_grant(fill_grant),
      .bc_valid(bc_valid),
      .bc_desc(batch_desc),
      .fwd_valid(fwd_valid),
      .fwd_dest(fwd_dest),
      .fwd_mqid(fwd_mqid),
      .fwd_rec(fwd_rec),
      .fwd_grant(fwd_grant),
      .replay_valid(replay_valid),
      .replay_req(replay_req),
      .replay_grant(replay_grant),
      .free_waiters(free_waiters),
      .free_replays(free_replays),
      .park_wait(park_wait),
      .old_fill(old_fill),
      .orphan(orphan),
      .replay_dead(replay_dead),
      .wcancel(wcancel)
  );

  // Reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Tracked request, by source TLB and miss-queue ID
  reg [TLB_ID_W-1:0] trk_src_q;
  reg [ MQ_ID_W-1:0] trk_mqid_q;

  always @(posedge clk) begin
    trk_src_q  <= trk_src;
    trk_mqid_q <= trk_mqid;
  end

  always @(*) begin
    if (started) assume (trk_src == trk_src_q && trk_mqid == trk_mqid_q);
    assume (trk_src < 2 && trk_mqid < 2);
  end

  function automatic is_trk;
    input [P_W-1:0] fields;
    begin
      is_trk = fields[F_SRC+:TLB_ID_W] == trk_src && fields[F_MQID+:MQ_ID_W] == trk_mqid;
    end
  endfunction

  // Admit lookups to S0 as the slice does: a waiter for every lookup in
  // flight, one more for the parked head when a new lookup enters, and a
  // park slot for every new lookup in flight
  wire [3:1] pipe_live = pipe_valid_q & ~pipe_dead_q;
  wire [2:0] lk_inflight = pipe_live[1] + pipe_live[2] + pipe_live[3];
  wire [2:0] new_inflight = (pipe_valid_q[1] && !pipe_replay_q[1]) +
      (pipe_valid_q[2] && !pipe_replay_q[2]) + (pipe_valid_q[3] && !pipe_replay_q[3]);
  wire new_take = new_s0 && !replay_grant;
  wire [P_W-1:0] replay_fields = req_fields(replay_req);

  reg trk_open_q;

  always @(*) begin
    assume (new_acc != 2'd3);
    if (rst_n) begin
      assume (!replay_grant || (replay_valid && (free_waiters > lk_inflight || replay_dead)));
      assume (!new_take || free_waiters > lk_inflight + park_wait);
      assume (!new_take || free_replays > new_inflight);

      // A TLB's ID names one request until it is answered
      assume (!VARY || !(new_take && is_trk(new_fields)) || !trk_open_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q  <= 3'b000;
      pipe_replay_q <= 3'b000;
      pipe_dead_q   <= 3'b000;
    end else begin
      pipe_valid_q  <= {pipe_valid_q[2:1], replay_grant || new_take};
      pipe_replay_q <= {pipe_replay_q[2:1], replay_grant};
      pipe_dead_q <= {
        s2_dead,
        pipe_valid_q[1] && (pipe_dead_q[1] || fields_dead(pipe_fields_q[1])),
        replay_grant && replay_dead
      };
    end
  end

  always @(posedge clk) begin
    pipe_fields_q[1] <= replay_grant ? replay_fields : new_fields;
    pipe_mark_q <= {
      pipe_mark_q[2:1],
      replay_grant ? replay_req[SREQ_MREQ_LSB+MREQ_MARK_LSB] : new_mark && VARY
    };
    pipe_fields_q[2] <= pipe_fields_q[1];
    pipe_fields_q[3] <= pipe_fields_q[2];
  end

  // Grants only for a valid offer, and no array write in a broadcast cycle
  always @(*) begin
    if (rst_n) begin
      assume (!fwd_grant || fwd_valid);
      assume (!fill_grant || (fill_valid && !bc_valid));
    end
  end

  // Walker: answers only an accepted request, tagging the result with the
  // request's key, access type and privilege
  reg [NUM_MSHRS-1:0] walk_pend_q;
  reg [1:0] walk_key_q[0:NUM_MSHRS-1];
  reg [2:0] walk_kind_q[0:NUM_MSHRS-1];
  wire walk_take = wreq_valid && wreq_ready;
  wire [MSHR_ID_W-1:0] walk_id = wreq[MREQ_MQID_LSB+:MSHR_ID_W];
  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_pend_q <= {NUM_MSHRS{1'b0}};
    end else begin
      for (m = 0; m < NUM_MSHRS; m = m + 1) begin
        if (wrsp_valid && wrsp_mshr == m) walk_pend_q[m] <= 1'b0;
        if (walk_take && walk_id == m) walk_pend_q[m] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      if (walk_take && walk_id == m) begin
        walk_key_q[m]  <= {wreq[MREQ_CTX_LSB+CTX_VMID_LSB], wreq[MREQ_VPN_LSB]};
        walk_kind_q[m] <= {wreq[MREQ_USER_LSB], wreq[MREQ_ACC_LSB+:ACC_W]};
      end
    end
  end

  wire [1:0] rsp_key = walk_key_q[wrsp_mshr[0]];
  wire [2:0] rsp_kind = walk_kind_q[wrsp_mshr[0]];

  assign wrsp_rec = {
    wrsp_epoch & {EPOCH_W{VARY}},
    {(RREC_EPOCH_LSB - RREC_PERM_LSB - PERM_W) {1'b0}},
    1'b0,
    rsp_kind,
    {(PN_W - 2) {1'b0}},
    rsp_key,
    wrsp_global,
    wrsp_gsize,
    wrsp_size,
    wrsp_status
  };

  always @(*) begin
    if (rst_n) begin
      assume (!wrsp_valid || (wrsp_mshr < NUM_MSHRS && walk_pend_q[wrsp_mshr[0]]));
      assume (wrsp_size != 2'd3 && wrsp_gsize != 2'd3);
      // CANCELLED only for a walk whose cancel is raised
      assume (wrsp_status != STATUS_CANCELLED || wcancel[wrsp_mshr[0]]);
    end
  end

  // Follow the tracked request from S0 to its answer
  reg [1:0] trk_key_q;
  reg [2:0] trk_kind_q;

  wire trk_enter = new_take && is_trk(new_fields);
  wire trk_hit = s3_valid && !s3_miss && is_trk(pipe_fields_q[3]);
  wire trk_fwd = fwd_grant && fwd_dest == trk_src && fwd_mqid == trk_mqid;
  wire [1:0] fwd_key = fwd_rec[RREC_PPN_LSB+:2];
  wire [2:0] fwd_kind = fwd_rec[RREC_PERM_LSB+:3];
  wire fwd_ok = fwd_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_OK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_open_q <= 1'b0;
      trk_key_q  <= 2'b00;
      trk_kind_q <= 3'b000;
    end else begin
      if (trk_hit || trk_fwd) trk_open_q <= 1'b0;
      if (trk_enter) begin
        trk_open_q <= 1'b1;
        trk_key_q  <= new_fields[F_KEY+:2];
        trk_kind_q <= {new_fields[F_USER], new_fields[F_ACC+:ACC_W]};
      end
    end
  end

  // The tracked request's orphan bit rises only while the request is open,
  // stays high until its answer, and has fallen before the next request of
  // its ID enters
  wire trk_dead = orphan[{trk_src[0], trk_mqid}];
  wire fwd_cancelled = fwd_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_CANCELLED;
  reg trk_dead_q;
  reg trk_post_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_dead_q <= 1'b0;
      trk_post_q <= 1'b0;
    end else begin
      trk_dead_q <= trk_dead;
      trk_post_q <= trk_hit || trk_fwd || (trk_post_q && trk_dead);
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!trk_dead || trk_open_q || trk_enter || trk_post_q);
      assume (!trk_enter || !trk_post_q);
      assume (!(trk_open_q && trk_dead_q) || trk_dead);
    end
  end

  // Every other bit is free, except that a waiter's bit does not fall while
  // the waiter is held
  reg [2*NUM_CORES*MQ_ENTRIES-1:0] orphan_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) orphan_prev_q <= {(2 * NUM_CORES * MQ_ENTRIES) {1'b0}};
    else orphan_prev_q <= orphan;
  end

  always @(*) begin : b_waiter_bits
    integer i;

    if (rst_n) begin
      for (i = 0; i < NUM_WAITERS; i = i + 1) begin
        if (u_dut.wt_valid_q[i] && orphan_prev_q[{u_dut.wt_dest_q[i][0], u_dut.wt_mqid_q[i]}])
          assume (orphan[{u_dut.wt_dest_q[i][0], u_dut.wt_mqid_q[i]}]);
      end
    end
  end

  // Places that can hold the tracked request
  reg trk_in_pipe;
  reg trk_waits;
  reg trk_parked;
  integer w;
  integer r;

  always @(*) begin
    trk_in_pipe = 1'b0;
    for (r = 1; r <= 3; r = r + 1) begin
      if (pipe_valid_q[r] && is_trk(pipe_fields_q[r])) trk_in_pipe = 1'b1;
    end
    trk_waits = 1'b0;
    for (w = 0; w < NUM_WAITERS; w = w + 1) begin
      if (u_dut.wt_valid_q[w] && u_dut.wt_dest_q[w] == trk_src && u_dut.wt_mqid_q[w] == trk_mqid)
        trk_waits = 1'b1;
    end
    trk_parked = 1'b0;
    for (r = 0; r < NUM_REPLAYS; r = r + 1) begin
      if (r < u_dut.rp_count_q && is_trk(
              req_fields(u_dut.rp_req_q[(u_dut.rp_head_q+r)%NUM_REPLAYS])
          ))
        trk_parked = 1'b1;
    end
  end

  // The forward register names a waiter that is still valid
  wire fwd_reg_ok = !u_dut.fwd_valid_q || (u_dut.wt_valid_q[u_dut.fwd_idx_q] &&
      u_dut.fwd_dest_q == u_dut.wt_dest_q[u_dut.fwd_idx_q] &&
      u_dut.fwd_mqid_q == u_dut.wt_mqid_q[u_dut.fwd_idx_q]);

  // The walk request register names an MSHR that waits to send its walk
  reg states_ok;

  always @(*) begin
    states_ok = !u_dut.wq_busy_q ||
        (u_dut.ms_valid_q[u_dut.wq_idx_q] && u_dut.ms_state_q[u_dut.wq_idx_q] == 2'd0);
    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      if (u_dut.ms_state_q[m] == 2'd3) states_ok = 1'b0;
    end
  end

  // Counters and pointers that agree with the entries they count
  reg [WT_CNT_W-1:0] waiters_free;

  always @(*) begin
    waiters_free = NUM_WAITERS;
    for (w = 0; w < NUM_WAITERS; w = w + 1) waiters_free = waiters_free - u_dut.wt_valid_q[w];
  end

  wire counts_ok = u_dut.wt_free_cnt_q == waiters_free && u_dut.rp_count_q <= NUM_REPLAYS &&
      u_dut.rp_tail_q == (u_dut.rp_head_q + u_dut.rp_count_q) % NUM_REPLAYS &&
      free_waiters >= lk_inflight && free_replays >= new_inflight &&
      u_dut.rp_busy_q == |(pipe_valid_q & pipe_replay_q);

`ifdef FORMAL_ANSWER
  // Copies of the tracked request, and replays of the parked head
  reg [2:0] trk_copies;
  reg replay_whole;
  reg parked_whole;

  always @(*) begin
    trk_copies   = 3'd0;
    replay_whole = 1'b1;
    for (r = 1; r <= 3; r = r + 1) begin
      if (pipe_valid_q[r] && !pipe_replay_q[r] && is_trk(pipe_fields_q[r]))
        trk_copies = trk_copies + 1'b1;
      if (pipe_valid_q[r] && pipe_replay_q[r] &&
          (u_dut.rp_count_q == 0 || !u_dut.rp_busy_q ||
           pipe_fields_q[r] != req_fields(
              u_dut.rp_req_q[u_dut.rp_head_q]
          )))
        replay_whole = 1'b0;
    end
    for (w = 0; w < NUM_WAITERS; w = w + 1) begin
      if (u_dut.wt_valid_q[w] && u_dut.wt_dest_q[w] == trk_src && u_dut.wt_mqid_q[w] == trk_mqid)
        trk_copies = trk_copies + 1'b1;
    end
    parked_whole = 1'b1;
    for (r = 0; r < NUM_REPLAYS; r = r + 1) begin
      if (r < u_dut.rp_count_q && is_trk(
              req_fields(u_dut.rp_req_q[(u_dut.rp_head_q+r)%NUM_REPLAYS])
          ))
        trk_copies = trk_copies + 1'b1;
      if (r < u_dut.rp_count_q && u_dut.rp_req_q[(u_dut.rp_head_q+r)%NUM_REPLAYS] != make_req(
              req_fields(u_dut.rp_req_q[(u_dut.rp_head_q+r)%NUM_REPLAYS]),
              u_dut.rp_req_q[(u_dut.rp_head_q+r)%NUM_REPLAYS][SREQ_MREQ_LSB+MREQ_MARK_LSB]
          ))
        parked_whole = 1'b0;
    end
  end

  // A cancelled MSHR is valid and holds the tracked request only while it
  // is dead, and a walk cancel belongs to a cancelled MSHR
  reg cancel_ok;

  always @(*) begin
    cancel_ok = (u_dut.ms_cancel_q & ~u_dut.ms_valid_q) == 0 &&
        (u_dut.ms_cancel_q & u_dut.ms_open_q) == 0 &&
        (u_dut.ms_wcancel_q & ~u_dut.ms_cancel_q) == 0;
    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      if (u_dut.ms_valid_q[m] && u_dut.ms_state_q[m] == 2'd2 && !u_dut.ms_cancel_q[m] &&
          u_dut.ms_rec_q[m][RREC_STATUS_LSB+:STATUS_W] == STATUS_CANCELLED)
        cancel_ok = 1'b0;
      if (u_dut.ms_wcancel_q[m] && u_dut.ms_state_q[m] == 2'd0) cancel_ok = 1'b0;
      if (u_dut.ms_state_q[m] == 2'd3) cancel_ok = 1'b0;
    end
    for (w = 0; w < NUM_WAITERS; w = w + 1) begin
      if (u_dut.wt_valid_q[w] && !u_dut.ms_valid_q[u_dut.wt_mshr_q[w]]) cancel_ok = 1'b0;
    end
    if (u_dut.fwd_valid_q && u_dut.fwd_dest_q == trk_src && u_dut.fwd_mqid_q == trk_mqid &&
        !u_dut.wt_elig[u_dut.fwd_idx_q])
      cancel_ok = 1'b0;
    for (w = 0; w < NUM_WAITERS; w = w + 1) begin
      if (u_dut.wt_valid_q[w] && u_dut.wt_dest_q[w] == trk_src && u_dut.wt_mqid_q[w] == trk_mqid &&
          u_dut.ms_cancel_q[u_dut.wt_mshr_q[w]] && !trk_dead)
        cancel_ok = 1'b0;
    end
  end

  // Check each group of rules together with the invariants that carry it,
  // so that the engine works on one property that is inductive as a whole
  wire once_rules =
  // Answer the tracked request once
  (!trk_hit || trk_open_q) && (!trk_fwd || trk_open_q) &&
  // Keep an open request in exactly one place until it is answered
  (trk_copies == (trk_open_q ? 3'd1 : 3'd0)) &&
      (!trk_open_q || trk_in_pipe || trk_waits || trk_parked) &&
  // Keep parked requests whole, and replay the head
  parked_whole && replay_whole && fwd_reg_ok && counts_ok &&
  // Answer a dead waiter with CANCELLED, and only a dead one
  (!trk_fwd || fwd_cancelled == trk_dead) && cancel_ok;

  // Key and kind of each MSHR, its walk and its result
  reg page_helpers;

  function automatic trk_same;
    input [P_W-1:0] fields;
    begin
      trk_same = fields[F_KEY+:2] == trk_key_q &&
          {fields[F_USER], fields[F_ACC+:ACC_W]} == trk_kind_q;
    end
  endfunction

  always @(*) begin
    page_helpers = fwd_reg_ok && counts_ok && states_ok &&
        (!u_dut.fwd_valid_q || u_dut.wt_elig[u_dut.fwd_idx_q]);
    for (w = 0; w < NUM_WAITERS; w = w + 1) begin
      if (u_dut.wt_valid_q[w] && !u_dut.ms_valid_q[u_dut.wt_mshr_q[w]]) page_helpers = 1'b0;
      if (u_dut.wt_valid_q[w] && u_dut.wt_dest_q[w] == trk_src && u_dut.wt_mqid_q[w] == trk_mqid &&
          ({u_dut.ms_ctx_q[u_dut.wt_mshr_q[w]][CTX_VMID_LSB], u_dut.ms_vpn_q[u_dut.wt_mshr_q[w]][0]} !=
           trk_key_q || {u_dut.wt_user_q[w], u_dut.wt_acc_q[w]} != trk_kind_q))
        page_helpers = 1'b0;
    end
    for (r = 1; r <= 3; r = r + 1) begin
      if (pipe_valid_q[r] && is_trk(pipe_fields_q[r]) && !trk_same(pipe_fields_q[r]))
        page_helpers = 1'b0;
    end
    for (r = 0; r < NUM_REPLAYS; r = r + 1) begin
      if (r < u_dut.rp_count_q && is_trk(
              req_fields(u_dut.rp_req_q[(u_dut.rp_head_q+r)%NUM_REPLAYS])
          ) && !trk_same(
              req_fields(u_dut.rp_req_q[(u_dut.rp_head_q+r)%NUM_REPLAYS])
          ))
        page_helpers = 1'b0;
    end
    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      if ((u_dut.ms_valid_q[m] && u_dut.ms_state_q[m] == 2'd1) != walk_pend_q[m])
        page_helpers = 1'b0;
      if (walk_pend_q[m] &&
          (walk_key_q[m] != {u_dut.ms_ctx_q[m][CTX_VMID_LSB], u_dut.ms_vpn_q[m][0]} ||
           walk_kind_q[m] != {u_dut.ms_user_q[m], u_dut.ms_acc_q[m]}))
        page_helpers = 1'b0;
      if (u_dut.ms_valid_q[m] && u_dut.ms_state_q[m] == 2'd2 && !u_dut.ms_cancel_q[m] &&
          (u_dut.ms_rec_q[m][RREC_PPN_LSB+:2] != {u_dut.ms_ctx_q[m][CTX_VMID_LSB], u_dut.ms_vpn_q[m][0]} ||
           u_dut.ms_rec_q[m][RREC_PERM_LSB+:3] != {u_dut.ms_user_q[m], u_dut.ms_acc_q[m]}))
        page_helpers = 1'b0;
    end
  end

  wire page_rules =
  // Answer only with the request's own page
  (!trk_fwd || fwd_cancelled || fwd_key == trk_key_q) &&
  // Give a fault or an error only to a waiter of the same access
  (!(trk_fwd && !fwd_ok) || fwd_cancelled || fwd_kind == trk_kind_q) && page_helpers && once_rules;

  always @(posedge clk) begin
    if (rst_n && started) begin
`ifdef FORMAL_PAGE
      assert (page_rules);
`else
      assert (once_rules);
`endif
    end
  end
`endif

`ifdef FORMAL_BOUND
  // Environment bounds, in cycles
  localparam WALK_TIME = 2;
  localparam READY_WAIT = 1;
  localparam FWD_WAIT = 1;
  localparam FILL_WAIT = 1;
  localparam SLOT_WAIT = 1;

  // Terms of the MSHR life for this walker and return port: the walk phase
  // W, one forward to every waiter F, and the walks K, which two waiters cap
  // below the six kinds
  localparam WALK_PHASE = 7;
  localparam FORWARD_ALL = NUM_WAITERS * (FWD_WAIT + 1);
  localparam WALK_LIMIT = NUM_WAITERS;
  localparam FAULT_PHASE = FORWARD_ALL + 3;
  localparam RESULT_PHASE = FORWARD_ALL + 3 * NUM_MSHRS + 3;
  localparam ROUND = WALK_PHASE + FORWARD_ALL + 3;
  localparam MSHR_LIFE = WALK_LIMIT * ROUND + 3 * NUM_MSHRS + 3;

  // Last result phase with a fill waiting, last walk phase before the walk
  // request register takes the MSHR, and last one before the walker does
  localparam FILL_PHASE = 3 * NUM_MSHRS - 1;
  localparam QUEUE_PHASE = 2;
  localparam SEND_PHASE = QUEUE_PHASE + READY_WAIT + 1;

  // Send no broadcast, because the bound counts no invalidation
  always @(*) assume (!bc_valid);

  // Count each accepted walk's age and each offer's wait
  reg [3:0] walk_age_q[0:NUM_MSHRS-1];
  reg [3:0] ready_wait_q;
  reg [3:0] fwd_wait_q;
  reg [3:0] fill_wait_q;
  reg [3:0] busy_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (m = 0; m < NUM_MSHRS; m = m + 1) walk_age_q[m] <= 4'd0;
      ready_wait_q <= 4'd0;
      fwd_wait_q   <= 4'd0;
      fill_wait_q  <= 4'd0;
      busy_run_q   <= 4'd0;
    end else begin
      for (m = 0; m < NUM_MSHRS; m = m + 1) begin
        if (walk_take && walk_id == m) walk_age_q[m] <= 4'd1;
        else if (walk_pend_q[m] && !(wrsp_valid && wrsp_mshr == m) && walk_age_q[m] != 4'd15)
          walk_age_q[m] <= walk_age_q[m] + 4'd1;
      end
      ready_wait_q <= (wreq_valid && !wreq_ready && ready_wait_q != 4'd15) ? ready_wait_q + 4'd1 : 4'd0;
      fwd_wait_q <= (fwd_valid && !fwd_grant && fwd_wait_q != 4'd15) ? fwd_wait_q + 4'd1 : 4'd0;
      fill_wait_q <= (fill_valid && !fill_grant && fill_wait_q != 4'd15) ? fill_wait_q + 4'd1 : 4'd0;
      busy_run_q <= (s0_busy && busy_run_q != 4'd15) ? busy_run_q + 4'd1 : 4'd0;
    end
  end

  // Answer every walk and grant every offer within its bound. S0 is busy
  // with higher-priority work for at most SLOT_WAIT cycles in a row, and
  // the parked head takes the first free slot that has a waiter for it.
  always @(*) begin
    if (rst_n) begin
      for (m = 0; m < NUM_MSHRS; m = m + 1) begin
        if (walk_pend_q[m] && walk_age_q[m] >= WALK_TIME) assume (wrsp_valid && wrsp_mshr == m);
      end
      if (wreq_valid && ready_wait_q >= READY_WAIT) assume (wreq_ready);
      if (fwd_valid && fwd_wait_q >= FWD_WAIT) assume (fwd_grant);
      if (fill_valid && fill_wait_q >= FILL_WAIT) assume (fill_grant);
      assume (!(s0_busy && busy_run_q >= SLOT_WAIT));
      assume (replay_grant == (replay_valid && !s0_busy && free_waiters > lk_inflight));
    end
  end

  // Count each MSHR's cycles in its walk phase and in its result phase, its
  // walks and walk phases since it was allocated, and its life. A fault or
  // an error is only forwarded, and a translation is also written into the
  // array.
  reg [3:0] walk_phase_q[0:NUM_MSHRS-1];
  reg [3:0] result_phase_q[0:NUM_MSHRS-1];
  reg [2:0] walks_q[0:NUM_MSHRS-1];
  reg [2:0] rounds_q[0:NUM_MSHRS-1];
  reg [5:0] life_q[0:NUM_MSHRS-1];
  wire [NUM_MSHRS-1:0] ms_alloc = {NUM_MSHRS{u_dut.s3_alloc}} & (1'b1 << u_dut.ms_free_idx);
  reg [NUM_MSHRS-1:0] ms_again;

  always @(*) begin
    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      ms_again[m] = u_dut.ms_valid_q[m] && u_dut.ms_state_q[m] == 2'd2 && u_dut.ms_done[m] &&
          u_dut.ms_has_any[m];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (m = 0; m < NUM_MSHRS; m = m + 1) begin
        walk_phase_q[m]   <= 4'd0;
        result_phase_q[m] <= 4'd0;
        walks_q[m]        <= 3'd0;
        rounds_q[m]       <= 3'd0;
        life_q[m]         <= 6'd0;
      end
    end else begin
      for (m = 0; m < NUM_MSHRS; m = m + 1) begin
        walk_phase_q[m] <= (u_dut.ms_walking[m] && walk_phase_q[m] != 4'd15) ?
            walk_phase_q[m] + 4'd1 : 4'd0;
        result_phase_q[m] <= (u_dut.ms_valid_q[m] && !u_dut.ms_walking[m] &&
                              result_phase_q[m] != 4'd15) ? result_phase_q[m] + 4'd1 : 4'd0;
        if (!u_dut.ms_valid_q[m]) walks_q[m] <= 3'd0;
        else if (walk_take && walk_id == m && walks_q[m] != 3'd7) walks_q[m] <= walks_q[m] + 3'd1;
        if (ms_alloc[m]) rounds_q[m] <= 3'd1;
        else if (!u_dut.ms_valid_q[m]) rounds_q[m] <= 3'd0;
        else if (ms_again[m] && rounds_q[m] != 3'd7) rounds_q[m] <= rounds_q[m] + 3'd1;
        if (ms_alloc[m]) life_q[m] <= 6'd1;
        else if (!u_dut.ms_valid_q[m]) life_q[m] <= 6'd0;
        else if (life_q[m] != 6'd63) life_q[m] <= life_q[m] + 6'd1;
      end
    end
  end

  // Count each waiter's cycles from its S3 cycle
  reg [5:0] wt_age_q[0:NUM_WAITERS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (w = 0; w < NUM_WAITERS; w = w + 1) wt_age_q[w] <= 6'd0;
    end else begin
      for (w = 0; w < NUM_WAITERS; w = w + 1) begin
        if (u_dut.s3_attach && u_dut.wt_free_idx == w) wt_age_q[w] <= 6'd1;
        else if (!u_dut.wt_valid_q[w] || (fwd_grant && u_dut.fwd_idx_q == w)) wt_age_q[w] <= 6'd0;
        else if (wt_age_q[w] != 6'd63) wt_age_q[w] <= wt_age_q[w] + 6'd1;
      end
    end
  end

  // Remember the MSHR of the waiter forwarded in the last cycle
  reg fwd_last_q;
  reg fwd_last_mshr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_last_q <= 1'b0;
      fwd_last_mshr_q <= 1'b0;
    end else begin
      fwd_last_q <= fwd_grant;
      fwd_last_mshr_q <= u_dut.wt_mshr_q[u_dut.fwd_idx_q];
    end
  end

  // Limits that the proof shows
  reg phases_ok;
  reg answers_ok;

  always @(*) begin
    phases_ok  = 1'b1;
    answers_ok = 1'b1;
    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      if (walk_phase_q[m] > WALK_PHASE || result_phase_q[m] > RESULT_PHASE ||
          walks_q[m] > WALK_LIMIT)
        phases_ok = 1'b0;
      if (result_phase_q[m] > FAULT_PHASE &&
          u_dut.ms_rec_q[m][RREC_STATUS_LSB+:STATUS_W] != STATUS_OK)
        phases_ok = 1'b0;
      if (life_q[m] > MSHR_LIFE) answers_ok = 1'b0;
    end
    for (w = 0; w < NUM_WAITERS; w = w + 1) begin
      if (u_dut.wt_valid_q[w] && wt_age_q[w] > MSHR_LIFE) answers_ok = 1'b0;
    end
  end

  // Strengthening invariants
  reg helpers_ok;
  reg walk_kind_seen;
  reg [1:0] ms_waiters;
  reg [1:0] req_count;

  always @(*) begin
    helpers_ok = fwd_reg_ok && counts_ok && states_ok &&
        (!u_dut.fwd_valid_q || u_dut.wt_elig[u_dut.fwd_idx_q]) &&
        ready_wait_q <= READY_WAIT && (wreq_valid || ready_wait_q == 0) &&
        fwd_wait_q <= FWD_WAIT && (fwd_valid || fwd_wait_q == 0) &&
        fill_wait_q <= FILL_WAIT && (fill_valid || fill_wait_q == 0) &&
        busy_run_q <= SLOT_WAIT &&
        u_dut.ms_cancel_q == 0 && u_dut.ms_wcancel_q == 0 && !u_dut.rp_head_dead_q &&
        pipe_dead_q == 0 &&
        (!u_dut.fl_valid_q || (u_dut.ms_fill_q[u_dut.fl_idx_q] && u_dut.ms_valid_q[u_dut.fl_idx_q]));
    req_count = 2'd0;
    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      if (u_dut.ms_valid_q[m] && u_dut.ms_state_q[m] == 2'd0) req_count = req_count + 2'd1;
    end
    if (req_count == 2 && !u_dut.wq_busy_q) helpers_ok = 1'b0;
    for (w = 0; w < NUM_WAITERS; w = w + 1) begin
      if (u_dut.wt_valid_q[w] && !u_dut.ms_valid_q[u_dut.wt_mshr_q[w]]) helpers_ok = 1'b0;
      if (!u_dut.wt_valid_q[w] && wt_age_q[w] != 0) helpers_ok = 1'b0;
      if (u_dut.wt_valid_q[w] && wt_age_q[w] > life_q[u_dut.wt_mshr_q[w]]) helpers_ok = 1'b0;
    end
    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      walk_kind_seen = 1'b0;
      ms_waiters = 2'd0;
      for (w = 0; w < NUM_WAITERS; w = w + 1) begin
        if (u_dut.wt_valid_q[w] && u_dut.wt_mshr_q[w] == m) begin
          ms_waiters = ms_waiters + 2'd1;
          if (u_dut.wt_acc_q[w] == u_dut.ms_acc_q[m] && u_dut.wt_user_q[w] == u_dut.ms_user_q[m])
            walk_kind_seen = 1'b1;
          // Round two and later walk for the kind of every waiter left
          if (rounds_q[m] >= 2 && u_dut.ms_walking[m] &&
              (u_dut.wt_acc_q[w] != u_dut.ms_acc_q[m] || u_dut.wt_user_q[w] != u_dut.ms_user_q[m]))
            helpers_ok = 1'b0;
        end
      end

      // Walk and result consistency
      if ((u_dut.ms_valid_q[m] && u_dut.ms_state_q[m] == 2'd1) != walk_pend_q[m]) helpers_ok = 1'b0;
      if (walk_pend_q[m] && (walk_age_q[m] == 0 || walk_age_q[m] > WALK_TIME)) helpers_ok = 1'b0;
      if (!u_dut.ms_valid_q[m] && (u_dut.ms_fill_q[m] || u_dut.ms_settle_q[m] != 0))
        helpers_ok = 1'b0;
      if (u_dut.ms_walking[m] &&
          (u_dut.ms_fill_q[m] || u_dut.ms_settle_q[m] != 0 || !walk_kind_seen ||
           (walk_phase_q[m] != 0 && result_phase_q[m] != 0)))
        helpers_ok = 1'b0;
      if (!u_dut.ms_walking[m] && walk_phase_q[m] != 0 && result_phase_q[m] != 0) helpers_ok = 1'b0;
      if (u_dut.ms_valid_q[m] && u_dut.ms_state_q[m] == 2'd2 &&
          u_dut.ms_rec_q[m][RREC_STATUS_LSB+:STATUS_W] != STATUS_OK &&
          (u_dut.ms_fill_q[m] || u_dut.ms_settle_q[m] != 0 ||
           !(u_dut.ms_has_elig[m] || (fwd_last_q && fwd_last_mshr_q == m))))
        helpers_ok = 1'b0;
      if (u_dut.ms_settle_q[m] == 2'd3 || (u_dut.ms_settle_q[m] != 0 && u_dut.ms_fill_q[m]))
        helpers_ok = 1'b0;
      if (u_dut.ms_open_q[m] && u_dut.ms_valid_q[m] && !(u_dut.ms_walking[m] && rounds_q[m] == 1))
        helpers_ok = 1'b0;

      // Walks and walk phases
      if (u_dut.ms_valid_q[m] && (rounds_q[m] == 0 || rounds_q[m] > WALK_LIMIT)) helpers_ok = 1'b0;
      if (u_dut.ms_valid_q[m] &&
          walks_q[m] != rounds_q[m] - ((u_dut.ms_state_q[m] == 2'd0) ? 3'd1 : 3'd0))
        helpers_ok = 1'b0;
      if (rounds_q[m] >= 2 && u_dut.ms_walking[m] && ms_waiters > 1) helpers_ok = 1'b0;

      // Life as the sum of the phases so far
      if (u_dut.ms_walking[m] && life_q[m] > 1 + (rounds_q[m] - 1) * ROUND + walk_phase_q[m])
        helpers_ok = 1'b0;
      if (u_dut.ms_valid_q[m] && !u_dut.ms_walking[m] &&
          life_q[m] > 1 + (rounds_q[m] - 1) * ROUND + WALK_PHASE + result_phase_q[m])
        helpers_ok = 1'b0;
    end
  end

  // Count each waiter's cycles since it became eligible
  reg [2:0] elig_age_q[0:NUM_WAITERS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (w = 0; w < NUM_WAITERS; w = w + 1) elig_age_q[w] <= 3'd0;
    end else begin
      for (w = 0; w < NUM_WAITERS; w = w + 1) begin
        if (u_dut.wt_elig[w] && !(fwd_grant && u_dut.fwd_idx_q == w) && elig_age_q[w] != 3'd7)
          elig_age_q[w] <= elig_age_q[w] + 3'd1;
        else elig_age_q[w] <= 3'd0;
      end
    end
  end

  // Remember the result phase in which each MSHR's fill was granted
  reg [3:0] grant_phase_q[0:NUM_MSHRS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (m = 0; m < NUM_MSHRS; m = m + 1) grant_phase_q[m] <= 4'd0;
    end else begin
      for (m = 0; m < NUM_MSHRS; m = m + 1) begin
        if (fill_grant && u_dut.fl_idx_q == m) grant_phase_q[m] <= result_phase_q[m];
        else if (!u_dut.ms_valid_q[m] || u_dut.ms_walking[m]) grant_phase_q[m] <= 4'd0;
      end
    end
  end

  // Invariants that make the limits inductive at a small depth. They are
  // written for two MSHRs and two waiters. A fill granted in result phase 3
  // or later was passed by the other MSHR's fill, and that MSHR cannot
  // bring a new eligible waiter before this one's late joiners are answered.
  reg timing_ok;
  reg fill_last;
  reg late;
  reg [3:0] late_phase;
  integer other;

  always @(*) begin
    timing_ok = 1'b1;
    fill_last = 1'b0;
    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      if (u_dut.ms_settle_q[m] == 2'd2) fill_last = 1'b1;
    end

    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      other = 1 - m;

      // Walk phase by the walk request register
      if (u_dut.ms_valid_q[m] && u_dut.ms_state_q[m] == 2'd0 &&
          !(u_dut.wq_busy_q && u_dut.wq_idx_q == m) && walk_phase_q[m] > QUEUE_PHASE)
        timing_ok = 1'b0;
      if (u_dut.ms_valid_q[m] && u_dut.ms_state_q[m] == 2'd0 && u_dut.wq_busy_q &&
          u_dut.wq_idx_q == m && walk_phase_q[m] > QUEUE_PHASE + 1 + ready_wait_q)
        timing_ok = 1'b0;
      if (walk_pend_q[m] && walk_phase_q[m] > SEND_PHASE + walk_age_q[m]) timing_ok = 1'b0;

      // Life longer than either phase, and results of the current epoch
      if (u_dut.ms_valid_q[m] &&
          (life_q[m] <= result_phase_q[m] || life_q[m] <= walk_phase_q[m]))
        timing_ok = 1'b0;
      if (u_dut.ms_valid_q[m] && u_dut.ms_state_q[m] == 2'd2 &&
          u_dut.ms_rec_q[m][RREC_EPOCH_LSB+:EPOCH_W] != 0)
        timing_ok = 1'b0;

      // Fill and settle by the result phase
      if (u_dut.ms_fill_q[m] && result_phase_q[m] > FILL_PHASE) timing_ok = 1'b0;
      if (u_dut.ms_fill_q[m] && result_phase_q[m] != 0 && !u_dut.fl_valid_q && !fill_last)
        timing_ok = 1'b0;
      if (u_dut.ms_settle_q[m] != 0 &&
          result_phase_q[m] != grant_phase_q[m] + 3 - u_dut.ms_settle_q[m])
        timing_ok = 1'b0;
      if (grant_phase_q[m] > FILL_PHASE || (u_dut.ms_fill_q[m] && grant_phase_q[m] != 0))
        timing_ok = 1'b0;
      if (u_dut.ms_valid_q[m] && !u_dut.ms_walking[m] && grant_phase_q[m] >= result_phase_q[m] &&
          grant_phase_q[m] != 0)
        timing_ok = 1'b0;

      // Late fill, passed by the other MSHR's fill
      if (u_dut.ms_fill_q[m] && result_phase_q[m] >= 3 &&
          !(u_dut.ms_valid_q[other] && !u_dut.ms_walking[other] && !u_dut.ms_fill_q[other] &&
            grant_phase_q[other] != 0 && result_phase_q[other] + 1 >= result_phase_q[m]))
        timing_ok = 1'b0;

      // Other MSHR after a late fill
      late = u_dut.ms_valid_q[m] && !u_dut.ms_walking[m] && grant_phase_q[m] >= 3;
      late_phase = result_phase_q[m] - grant_phase_q[m];
      if (late && u_dut.ms_valid_q[other] &&
          !(!u_dut.ms_walking[other] && result_phase_q[other] + 1 >= result_phase_q[m] &&
            grant_phase_q[other] != 0 &&
            result_phase_q[other] - grant_phase_q[other] >= late_phase + 2) &&
          !(u_dut.ms_walking[other] && walk_phase_q[other] + 2 <= late_phase) &&
          !(!u_dut.ms_walking[other] && result_phase_q[other] + 5 <= late_phase))
        timing_ok = 1'b0;
    end

    // Offers of eligible work only
    if (u_dut.fl_valid_q && result_phase_q[u_dut.fl_idx_q] == 0) timing_ok = 1'b0;
    if (u_dut.fwd_valid_q && elig_age_q[u_dut.fwd_idx_q] == 0) timing_ok = 1'b0;

    for (w = 0; w < NUM_WAITERS; w = w + 1) begin
      // Eligible since the waiter's S3 cycle or the result, whichever is later
      if (!u_dut.wt_elig[w] && elig_age_q[w] != 0) timing_ok = 1'b0;
      if (u_dut.wt_elig[w] && elig_age_q[w] != wt_age_q[w] - 1 &&
          elig_age_q[w] != result_phase_q[u_dut.wt_mshr_q[w]])
        timing_ok = 1'b0;
      if (u_dut.wt_elig[w] && (elig_age_q[w] > wt_age_q[w] - 1 ||
                               elig_age_q[w] > result_phase_q[u_dut.wt_mshr_q[w]]))
        timing_ok = 1'b0;
      if (u_dut.wt_valid_q[w] && !u_dut.ms_walking[u_dut.wt_mshr_q[w]] &&
          rounds_q[u_dut.wt_mshr_q[w]] >= WALK_LIMIT && !u_dut.wt_elig[w])
        timing_ok = 1'b0;

      // Joins only before a fault, and within the fill window of a translation
      if (u_dut.wt_elig[w] &&
          u_dut.ms_rec_q[u_dut.wt_mshr_q[w]][RREC_STATUS_LSB+:STATUS_W] != STATUS_OK &&
          result_phase_q[u_dut.wt_mshr_q[w]] > elig_age_q[w])
        timing_ok = 1'b0;
      if (u_dut.wt_elig[w] && !u_dut.ms_fill_q[u_dut.wt_mshr_q[w]] &&
          result_phase_q[u_dut.wt_mshr_q[w]] > elig_age_q[w] + grant_phase_q[u_dut.wt_mshr_q[w]] + 3)
        timing_ok = 1'b0;

      // Forward each waiter within two grants
      if (u_dut.wt_elig[w] && elig_age_q[w] > FORWARD_ALL) timing_ok = 1'b0;
      if (u_dut.wt_elig[w] && elig_age_q[w] != 0 && !u_dut.fwd_valid_q) timing_ok = 1'b0;
      if (elig_age_q[w] >= 3 && u_dut.fwd_idx_q != w) timing_ok = 1'b0;
      if (elig_age_q[w] == FORWARD_ALL && fwd_wait_q == 0) timing_ok = 1'b0;
      if (elig_age_q[w] == 2 && u_dut.fwd_idx_q != w && fwd_wait_q == 0) timing_ok = 1'b0;
      for (r = 0; r < NUM_WAITERS; r = r + 1) begin
        if (r != w && u_dut.wt_valid_q[w] && u_dut.wt_valid_q[r] && wt_age_q[w] == wt_age_q[r])
          timing_ok = 1'b0;
        if (r != w && elig_age_q[w] >= 3 && u_dut.wt_elig[r] && elig_age_q[r] + 3 > elig_age_q[w])
          timing_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL_REACH
  // Reach the longest walk phase, a second walk, a long fault and a long
  // translation
  reg reach_walk;
  reg reach_again;
  reg reach_fault;
  reg reach_result;

  always @(*) begin
    reach_walk   = 1'b0;
    reach_again  = 1'b0;
    reach_fault  = 1'b0;
    reach_result = 1'b0;
    for (m = 0; m < NUM_MSHRS; m = m + 1) begin
      if (walk_phase_q[m] == WALK_PHASE) reach_walk = 1'b1;
      if (rounds_q[m] == 2 && walk_pend_q[m]) reach_again = 1'b1;
      if (result_phase_q[m] >= FAULT_PHASE - 1 &&
          u_dut.ms_rec_q[m][RREC_STATUS_LSB+:STATUS_W] != STATUS_OK)
        reach_fault = 1'b1;
      if (result_phase_q[m] >= RESULT_PHASE - 2 &&
          u_dut.ms_rec_q[m][RREC_STATUS_LSB+:STATUS_W] == STATUS_OK)
        reach_result = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && started) begin
      cover (reach_walk);
      cover (reach_again);
      cover (reach_fault);
      cover (reach_result);
    end
  end
`else
  always @(posedge clk) begin
    if (rst_n && started) begin
      assert (phases_ok && answers_ok && helpers_ok);
      assert (timing_ok);
    end
  end
`endif
`endif

`ifdef FORMAL_OWN
  always @(posedge clk) begin
    if (rst_n && started) begin
      // One open MSHR per key
      assert (!(u_dut.ms_valid_q == 2'b11 && u_dut.ms_open_q == 2'b11 &&
                u_dut.ms_ctx_q[0] == u_dut.ms_ctx_q[1] && u_dut.ms_vpn_q[0] == u_dut.ms_vpn_q[1]));

      // A waiter belongs to a live MSHR
      for (w = 0; w < NUM_WAITERS; w = w + 1) begin
        assert (!u_dut.wt_valid_q[w] || u_dut.ms_valid_q[u_dut.wt_mshr_q[w]]);
      end

      // One walk at a time per MSHR
      assert (!walk_take || (walk_id < NUM_MSHRS && !walk_pend_q[walk_id[0]]));

      // A cancel only for an accepted walk of a busy MSHR, never beside its
      // walk request, and no merge into or array write from a cancelled MSHR
      for (m = 0; m < NUM_MSHRS; m = m + 1) begin
        assert (!wcancel[m] || (u_dut.ms_valid_q[m] && u_dut.ms_cancel_q[m]));
        assert (!wcancel[m] || !(wreq_valid && walk_id == m));
        assert (!(wcancel[m] && u_dut.ms_state_q[m] == 2'd1) || walk_pend_q[m]);
      end
      assert (!u_dut.s3_merge || !u_dut.ms_cancel_q[u_dut.ms_match_idx]);
      assert (!fill_valid || !u_dut.ms_cancel_q[u_dut.fl_idx_q]);
    end
  end
`endif

`ifdef FORMAL_COVER
  always @(posedge clk) begin
    if (rst_n && started) begin
      cover (trk_fwd && !fwd_ok);
      cover (trk_hit && s3_replay);
    end
  end
`endif

endmodule
