// Slice miss handling assertions

module pst_l2_mshr_sva (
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
    bc_valid,
    fwd_grant,
    fwd_dest,
    fwd_mqid,
    fwd_rec
);

  parameter NUM_MSHRS = 8;
  parameter NUM_WAITERS = 16;
  parameter NUM_REPLAYS = 4;

  // Longest walk from an MSHR's walk request to its result, and the cycles
  // that one forward or one replay can wait, as the slice checker takes them
  parameter WALK_LIMIT = 1000;
  parameter FORWARD_LIMIT = 16;
  parameter REPLAY_LIMIT = 16;
  localparam WALKS_PER_MSHR = 6;
  localparam MSHR_LIFE = WALKS_PER_MSHR * (WALK_LIMIT + NUM_WAITERS * FORWARD_LIMIT + 3) + 3 * NUM_MSHRS + 3;
  localparam ANSWER_LIMIT = 2 * MSHR_LIFE + NUM_WAITERS * FORWARD_LIMIT + NUM_REPLAYS * REPLAY_LIMIT;
  localparam BC_ALLOWANCE = 2 * WALKS_PER_MSHR * WALK_LIMIT;

  `include "pst_defs.vh"

  localparam NUM_IDS = (1 << TLB_ID_W) * (1 << MQ_ID_W);
  localparam ID_W = TLB_ID_W + MQ_ID_W;

  input clk;
  input rst_n;
  input s3_valid;
  input s3_miss;
  input s3_replay;
  input [SREQ_W-1:0] s3_req;
  input wreq_valid;
  input wreq_ready;
  input [WREQ_W-1:0] wreq;
  input wrsp_valid;
  input [MSHR_ID_W-1:0] wrsp_mshr;
  input [RREC_W-1:0] wrsp_rec;
  input bc_valid;
  input fwd_grant;
  input [TLB_ID_W-1:0] fwd_dest;
  input [MQ_ID_W-1:0] fwd_mqid;
  input [RREC_W-1:0] fwd_rec;

  wire [ID_W-1:0] s3_id = {s3_req[SREQ_SRC_LSB+:TLB_ID_W], s3_req[MREQ_MQID_LSB+:MQ_ID_W]};
  wire [ID_W-1:0] fwd_id = {fwd_dest, fwd_mqid};
  wire [CTX_W+PN_W-1:0] s3_key = {s3_req[MREQ_CTX_LSB+:CTX_W], s3_req[MREQ_VPN_LSB+:PN_W]};
  wire [CTX_W+PN_W-1:0] wreq_key = {wreq[MREQ_CTX_LSB+:CTX_W], wreq[MREQ_VPN_LSB+:PN_W]};
  wire s3_new_miss = s3_valid && s3_miss && !s3_replay;
  wire s3_replay_hit = s3_valid && !s3_miss && s3_replay;

  // Requests that entered the MSHRs and are not yet answered
  logic [NUM_IDS-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (fwd_grant) open_q[fwd_id] <= 1'b0;
      if (s3_replay_hit) open_q[s3_id] <= 1'b0;
      if (s3_new_miss) open_q[s3_id] <= 1'b1;
    end
  end

  // Key, age and broadcast count of each open request
  logic [CTX_W+PN_W-1:0] key_q[NUM_IDS];
  logic [31:0] age_q[NUM_IDS];
  logic [31:0] bc_seen_q[NUM_IDS];
  logic [31:0] bc_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_count_q <= '0;
      for (int i = 0; i < NUM_IDS; i++) age_q[i] <= '0;
    end else begin
      if (bc_valid) bc_count_q <= bc_count_q + 1;
      for (int i = 0; i < NUM_IDS; i++) begin
        if (open_q[i]) age_q[i] <= age_q[i] + 1;
      end
      if (s3_new_miss) age_q[s3_id] <= 1;
    end
  end

  // Broadcast count when each MSHR was last free and last walking
  logic [31:0] bc_mshr_q  [NUM_MSHRS];
  logic [31:0] bc_result_q[NUM_MSHRS];

  always_ff @(posedge clk) begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (!pst_l2_mshr.ms_valid_q[m]) bc_mshr_q[m] <= bc_count_q;
      if (!pst_l2_mshr.ms_valid_q[m] || pst_l2_mshr.ms_walking[m]) bc_result_q[m] <= bc_count_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_new_miss) begin
      key_q[s3_id] <= s3_key;
      bc_seen_q[s3_id] <= bc_count_q;
    end
  end

  // Open requests past the answer limit, widened for every broadcast cycle
  logic late;

  always_comb begin
    late = 1'b0;
    for (int i = 0; i < NUM_IDS; i++) begin
      if (open_q[i] && age_q[i] > ANSWER_LIMIT + (bc_count_q - bc_seen_q[i]) * BC_ALLOWANCE)
        late = 1'b1;
    end
  end

  // Places that hold each open request
  logic [NUM_IDS-1:0] held;
  logic held_twice;
  logic two_open;
  logic [NUM_WAITERS-1:0] waiter_orphan;
  logic fault_mismatch;

  always_comb begin
    held = '0;
    held_twice = 1'b0;
    for (int w = 0; w < NUM_WAITERS; w++) begin
      if (pst_l2_mshr.wt_valid_q[w]) begin
        if (held[{pst_l2_mshr.wt_dest_q[w], pst_l2_mshr.wt_mqid_q[w]}]) held_twice = 1'b1;
        held[{pst_l2_mshr.wt_dest_q[w], pst_l2_mshr.wt_mqid_q[w]}] = 1'b1;
      end
    end
    for (int r = 0; r < NUM_REPLAYS; r++) begin : b_park
      logic [SREQ_W-1:0] parked;
      parked = pst_l2_mshr.rp_req_q[(pst_l2_mshr.rp_head_q+r)%NUM_REPLAYS];
      if (r < pst_l2_mshr.rp_count_q) begin
        if (held[{parked[SREQ_SRC_LSB+:TLB_ID_W], parked[MREQ_MQID_LSB+:MQ_ID_W]}])
          held_twice = 1'b1;
        held[{parked[SREQ_SRC_LSB+:TLB_ID_W], parked[MREQ_MQID_LSB+:MQ_ID_W]}] = 1'b1;
      end
    end

    two_open = 1'b0;
    for (int a = 0; a < NUM_MSHRS; a++) begin
      for (int b = a + 1; b < NUM_MSHRS; b++) begin
        if (pst_l2_mshr.ms_valid_q[a] && pst_l2_mshr.ms_open_q[a] && pst_l2_mshr.ms_valid_q[b] &&
            pst_l2_mshr.ms_open_q[b] && pst_l2_mshr.ms_ctx_q[a] == pst_l2_mshr.ms_ctx_q[b] &&
            pst_l2_mshr.ms_vpn_q[a] == pst_l2_mshr.ms_vpn_q[b])
          two_open = 1'b1;
      end
    end

    for (int w = 0; w < NUM_WAITERS; w++) begin
      waiter_orphan[w] = pst_l2_mshr.wt_valid_q[w] &&
          !pst_l2_mshr.ms_valid_q[pst_l2_mshr.wt_mshr_q[w]];
    end

    fault_mismatch = fwd_grant && fwd_rec[RREC_STATUS_LSB+:STATUS_W] != STATUS_OK &&
        fwd_rec[RREC_STATUS_LSB+:STATUS_W] != STATUS_CANCELLED &&
        (pst_l2_mshr.wt_acc_q[pst_l2_mshr.fwd_idx_q] !=
         pst_l2_mshr.ms_acc_q[pst_l2_mshr.wt_mshr_q[pst_l2_mshr.fwd_idx_q]] ||
         pst_l2_mshr.wt_user_q[pst_l2_mshr.fwd_idx_q] !=
         pst_l2_mshr.ms_user_q[pst_l2_mshr.wt_mshr_q[pst_l2_mshr.fwd_idx_q]]);
  end

  // Walk requests waiting for their result, by MSHR, with the key of the
  // last walk and the record it returned
  logic [NUM_MSHRS-1:0] walk_q;
  logic [CTX_W+PN_W-1:0] walk_key_q[NUM_MSHRS];
  logic [RREC_W-1:0] walk_rec_q[NUM_MSHRS];
  wire [MSHR_ID_W-1:0] walk_id = wreq[MREQ_MQID_LSB+:MSHR_ID_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= '0;
    end else begin
      if (wrsp_valid && wrsp_mshr < NUM_MSHRS) walk_q[wrsp_mshr] <= 1'b0;
      if (wreq_valid && wreq_ready) walk_q[walk_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (wreq_valid && wreq_ready && walk_id < NUM_MSHRS) walk_key_q[walk_id] <= wreq_key;
    if (wrsp_valid && wrsp_mshr < NUM_MSHRS && walk_q[wrsp_mshr]) walk_rec_q[wrsp_mshr] <= wrsp_rec;
  end

  // The forwarded waiter's MSHR, whose last walk must be of the waiter's key
  wire [MSHR_ID_W-1:0] fwd_mshr = MSHR_ID_W'(pst_l2_mshr.wt_mshr_q[pst_l2_mshr.fwd_idx_q]);

  // Answer each request once, and only while it is open
  a_new_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) s3_new_miss |-> !open_q[s3_id]);
  a_fwd_open :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_grant |-> open_q[fwd_id]);
  a_replay_open :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid && s3_replay |-> open_q[s3_id]);

  // Keep every open request in exactly one waiter or park slot
  a_open_held :
  assert property (@(posedge clk) disable iff (!rst_n) (open_q & ~held) == '0);
  a_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) !held_twice);

  // Answer only with the result of a walk of the request's own page, with
  // the answer-only flag of the result or of the MSHR
  localparam [RREC_W-1:0] AO_MASK = {{(RREC_W - 1) {1'b0}}, 1'b1} << RREC_AO_LSB;

  // A CANCELLED answer carries no walk record
  wire fwd_cancelled = fwd_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_CANCELLED;

  a_fwd_own_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_grant && !fwd_cancelled |-> walk_key_q[fwd_mshr] == key_q[fwd_id] &&
      (fwd_rec & ~AO_MASK) == (walk_rec_q[fwd_mshr] & ~AO_MASK));
  a_fwd_ao :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_grant && !fwd_cancelled |-> fwd_rec[RREC_AO_LSB] ==
      (walk_rec_q[fwd_mshr][RREC_AO_LSB] || pst_l2_mshr.ms_mark_q[fwd_mshr]));

  // A marked MSHR is closed to merges and holds no array write, and a
  // marked miss merges into nothing
  a_marked_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pst_l2_mshr.ms_valid_q & pst_l2_mshr.ms_mark_q &
       (pst_l2_mshr.ms_open_q | pst_l2_mshr.ms_fill_q)) == '0);
  a_no_marked_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
      pst_l2_mshr.s3_merge |-> !pst_l2_mshr.s3_mark &&
      !pst_l2_mshr.ms_mark_q[pst_l2_mshr.ms_match_idx]);

  // Hold a result for at most one forward to every waiter and a fill, and
  // walk at most once for each access type and privilege of the waiters
  localparam RESULT_LIMIT = NUM_WAITERS * FORWARD_LIMIT + 3 * NUM_MSHRS + 3;
  localparam WALKS_LIMIT = (NUM_WAITERS < WALKS_PER_MSHR) ? NUM_WAITERS : WALKS_PER_MSHR;
  logic [31:0] result_age_q[NUM_MSHRS];
  logic [31:0] walks_q[NUM_MSHRS];
  logic result_late;
  logic walks_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < NUM_MSHRS; m++) begin
        result_age_q[m] <= '0;
        walks_q[m] <= '0;
      end
    end else begin
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (pst_l2_mshr.ms_valid_q[m] && !pst_l2_mshr.ms_walking[m])
          result_age_q[m] <= result_age_q[m] + 1;
        else result_age_q[m] <= '0;
        if (!pst_l2_mshr.ms_valid_q[m]) walks_q[m] <= '0;
        else if (wreq_valid && wreq_ready && walk_id == m) walks_q[m] <= walks_q[m] + 1;
      end
    end
  end

  always_comb begin
    result_late = 1'b0;
    walks_over  = 1'b0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (result_age_q[m] > RESULT_LIMIT + (bc_count_q - bc_result_q[m]) * 8) result_late = 1'b1;
      if (walks_q[m] > WALKS_LIMIT + (bc_count_q - bc_mshr_q[m]) * WALKS_PER_MSHR)
        walks_over = 1'b1;
    end
  end

  a_result_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !result_late);
  a_walks_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !walks_over);

  // Answer every request within the limit
  a_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !late);

  // One open MSHR per key, and no waiter of a free MSHR
  a_one_open_per_key :
  assert property (@(posedge clk) disable iff (!rst_n) !two_open);
  a_waiter_owned :
  assert property (@(posedge clk) disable iff (!rst_n) waiter_orphan == '0);

  // A fault or an error only for a waiter of the walk's access and privilege
  a_fault_to_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_mismatch);

  // One walk at a time per MSHR
  a_walk_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      wreq_valid && wreq_ready |-> walk_id < NUM_MSHRS && !walk_q[walk_id]);

endmodule

bind pst_l2_mshr pst_l2_mshr_sva #(
    .NUM_MSHRS  (NUM_MSHRS),
    .NUM_WAITERS(NUM_WAITERS),
    .NUM_REPLAYS(NUM_REPLAYS)
) u_mshr_sva (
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
    .bc_valid(bc_valid),
    .fwd_grant(fwd_grant),
    .fwd_dest(fwd_dest),
    .fwd_mqid(fwd_mqid),
    .fwd_rec(fwd_rec)
);
