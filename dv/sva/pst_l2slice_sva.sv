// L2 slice assertions

module pst_l2slice_sva (
    clk,
    rst_n,
    sreq_valid,
    sreq,
    ret_pre_valid,
    ret_pre_dest,
    ret_pre_mqid,
    ret_valid,
    ret_dest,
    ret_mqid,
    ret_credit,
    wreq_valid,
    wreq_ready,
    wreq,
    wreq_withdraw,
    wrsp_valid,
    wrsp_mshr,
    sdn_bc_valid,
    sdn_bc_first,
    inv_ack,
    ret_cred,
    lk_s1,
    lk_s2,
    inq_count,
    s3_valid,
    replay_grant,
    s3_attach,
    s3_alloc,
    s3_park,
    s3_replay,
    s3_key_wait,
    waiter_valid,
    free_waiters,
    park_count,
    park_head,
    park_tail,
    mshr_valid,
    mshr_waiting,
    mshr_walking,
    probe_count,
    filter_active
);

  parameter NUM_WAITERS = 16;
  parameter NUM_REPLAYS = 4;
  parameter NUM_MSHRS = 8;
  parameter PROBE_DEPTH = 8;

  // Longest time from an MSHR's walk request to its result that the
  // environment gives, and the cycles that one forward or one replay can wait
  // for the return port and S0. They set the park bound of the specification.
  parameter WALK_LIMIT = 1000;
  parameter FORWARD_LIMIT = 16;
  parameter REPLAY_LIMIT = 16;
  localparam WALKS_PER_MSHR = 6;
  localparam MSHR_LIFE = WALKS_PER_MSHR * (WALK_LIMIT + NUM_WAITERS * FORWARD_LIMIT + 3) + 3 * NUM_MSHRS + 3;
  localparam PARK_LIMIT = MSHR_LIFE + NUM_WAITERS * FORWARD_LIMIT + NUM_REPLAYS * REPLAY_LIMIT;
  localparam RP_W = (NUM_REPLAYS > 1) ? $clog2(NUM_REPLAYS) : 1;
  localparam RP_CNT_W = $clog2(NUM_REPLAYS + 1);

  `include "pst_defs.vh"

  input clk;
  input rst_n;
  input sreq_valid;
  input [SREQ_W-1:0] sreq;
  input ret_pre_valid;
  input [TLB_ID_W-1:0] ret_pre_dest;
  input [MQ_ID_W-1:0] ret_pre_mqid;
  input ret_valid;
  input [TLB_ID_W-1:0] ret_dest;
  input [MQ_ID_W-1:0] ret_mqid;
  input ret_credit;
  input wreq_valid;
  input wreq_ready;
  input [WREQ_W-1:0] wreq;
  input wreq_withdraw;
  input wrsp_valid;
  input [MSHR_ID_W-1:0] wrsp_mshr;
  input sdn_bc_valid;
  input sdn_bc_first;
  input inv_ack;
  input [2:0] ret_cred;
  input lk_s1;
  input lk_s2;
  input [2:0] inq_count;
  input s3_valid;
  input replay_grant;
  input s3_attach;
  input s3_alloc;
  input s3_park;
  input s3_replay;
  input s3_key_wait;
  input [NUM_WAITERS-1:0] waiter_valid;
  input [$clog2(NUM_WAITERS + 1)-1:0] free_waiters;
  input [RP_CNT_W-1:0] park_count;
  input [RP_W-1:0] park_head;
  input [RP_W-1:0] park_tail;
  input [NUM_MSHRS-1:0] mshr_valid;
  input [NUM_MSHRS-1:0] mshr_waiting;
  input [NUM_MSHRS-1:0] mshr_walking;
  input [$clog2(PROBE_DEPTH+1)-1:0] probe_count;
  input [3:0] filter_active;

  localparam KEYS = 16 * 8;

  // Requests outstanding by destination and miss-queue ID
  reg [KEYS-1:0] open_q;
  reg [NUM_MSHRS-1:0] walk_open_q;
  reg batch_open_q;
  wire [6:0] req_key = {sreq[SREQ_SRC_LSB+:TLB_ID_W], sreq[SREQ_MREQ_LSB+MREQ_MQID_LSB+:MQ_ID_W]};
  wire [6:0] ret_key = {ret_dest, ret_mqid};
  wire wreq_fire = wreq_valid && wreq_ready;
  wire [MSHR_ID_W-1:0] wreq_id = wreq[MREQ_MQID_LSB+:MSHR_ID_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= {KEYS{1'b0}};
      walk_open_q <= {NUM_MSHRS{1'b0}};
      batch_open_q <= 1'b0;
    end else begin
      if (ret_valid) open_q[ret_key] <= 1'b0;
      if (sreq_valid) open_q[req_key] <= 1'b1;
      if (wrsp_valid) walk_open_q[wrsp_mshr] <= 1'b0;
      if (wreq_fire) walk_open_q[wreq_id] <= 1'b1;
      if (sdn_bc_valid && sdn_bc_first) batch_open_q <= 1'b1;
      else if (inv_ack) batch_open_q <= 1'b0;
    end
  end

  // Every request answered exactly once
  a_req_unique :
  assert property (@(posedge clk) disable iff (!rst_n) sreq_valid |-> !open_q[req_key]);
  a_ret_once :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> open_q[ret_key]);

  // Every MSHR walk answered exactly once
  a_walk_unique :
  assert property (@(posedge clk) disable iff (!rst_n) wreq_fire |-> !walk_open_q[wreq_id]);
  a_walk_once :
  assert property (@(posedge clk) disable iff (!rst_n) wrsp_valid |-> walk_open_q[wrsp_mshr]);
  a_walk_mshr_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrsp_valid |-> mshr_valid[wrsp_mshr] && mshr_waiting[wrsp_mshr]);

  // Walk request held until taken or withdrawn by a cancel. Only its mark
  // can change, from clear to set, when a descriptor retires its context
  // while it waits.
  localparam [WREQ_W-1:0] WREQ_MARK = {{(WREQ_W - 1) {1'b0}}, 1'b1} << MREQ_MARK_LSB;

  a_wreq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wreq_valid && !wreq_ready && !wreq_withdraw |=> wreq_valid && $stable(
      wreq & ~WREQ_MARK
  ) && (wreq[MREQ_MARK_LSB] || !$past(
      wreq[MREQ_MARK_LSB]
  )));

  // Notice and return pairing
  a_ret_after_notice :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> $past(
      ret_pre_valid
  ) && ret_dest == $past(
      ret_pre_dest
  ) && ret_mqid == $past(
      ret_pre_mqid
  ));
  a_notice_then_ret :
  assert property (@(posedge clk) disable iff (!rst_n) ret_pre_valid |=> ret_valid);

  // Return credits never negative or above the pool
  a_cred_max :
  assert property (@(posedge clk) disable iff (!rst_n) ret_cred <= XBAR_RET_CREDITS);
  a_cred_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, ret_cred} >= {3'd0, lk_s1} + {3'd0, lk_s2});
  a_cred_spend :
  assert property (@(posedge clk) disable iff (!rst_n) ret_pre_valid |-> ret_cred != 3'd0);
  a_cred_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_credit |-> ret_cred < XBAR_RET_CREDITS || ret_pre_valid);

  // Input queue and miss resources never overflow
  a_inq_room :
  assert property (@(posedge clk) disable iff (!rst_n) sreq_valid |-> inq_count < SLICE_INQ_DEPTH);
  a_waiter_room :
  assert property (@(posedge clk) disable iff (!rst_n) s3_attach |-> !(&waiter_valid));
  a_waiter_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_waiters == $countones(~waiter_valid));
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_park && !s3_replay |-> park_count < NUM_REPLAYS);

  // A replay that entered for a free MSHR always finds one, unless its key's
  // fill window holds it back, and a new miss never takes an MSHR kept for
  // the parked misses
  reg replay_free_s1;
  reg replay_free_s2;
  reg replay_free_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_free_s1 <= 1'b0;
      replay_free_s2 <= 1'b0;
      replay_free_s3 <= 1'b0;
    end else begin
      replay_free_s1 <= replay_grant && !(&mshr_valid);
      replay_free_s2 <= replay_free_s1;
      replay_free_s3 <= replay_free_s2;
    end
  end

  a_replay_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_replay && replay_free_s3 && !s3_key_wait |-> !s3_park);
  a_park_reserves :
  assert property (@(posedge clk) disable iff (!rst_n) s3_alloc && !s3_replay |-> $countones(
      ~mshr_valid
  ) > park_count);

  // Park wait within the bound, ages kept per slot of the queue
  reg [NUM_REPLAYS-1:0] park_used_q;
  reg [31:0] park_age_q[0:NUM_REPLAYS-1];
  wire park_pop = s3_valid && s3_replay && !s3_park;
  wire park_push = s3_park && !s3_replay;
  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_used_q <= '0;
      for (r = 0; r < NUM_REPLAYS; r = r + 1) park_age_q[r] <= '0;
    end else begin
      for (r = 0; r < NUM_REPLAYS; r = r + 1) begin
        if (park_used_q[r]) park_age_q[r] <= park_age_q[r] + 1;
      end
      if (park_pop) park_used_q[park_head] <= 1'b0;
      if (park_push) begin
        park_used_q[park_tail] <= 1'b1;
        park_age_q[park_tail]  <= '0;
      end
    end
  end

  genvar p;
  generate
    for (p = 0; p < NUM_REPLAYS; p = p + 1) begin : g_park
      a_park_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          park_used_q[p] |-> park_age_q[p] <= PARK_LIMIT);
    end
  endgenerate

  // The environment keeps its side of the bound
  reg [31:0] walk_age_q[0:NUM_MSHRS-1];
  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (m = 0; m < NUM_MSHRS; m = m + 1) walk_age_q[m] <= '0;
    end else begin
      for (m = 0; m < NUM_MSHRS; m = m + 1) begin
        if (mshr_walking[m]) walk_age_q[m] <= walk_age_q[m] + 1;
        else walk_age_q[m] <= '0;
      end
    end
  end

  generate
    for (p = 0; p < NUM_MSHRS; p = p + 1) begin : g_walk
      a_walk_limit :
      assert property (@(posedge clk) disable iff (!rst_n) walk_age_q[p] <= WALK_LIMIT);
    end
  endgenerate
  a_probe_room :
  assert property (@(posedge clk) disable iff (!rst_n) probe_count <= PROBE_DEPTH);

  // Every filter retires within 1,024 cycles and its drain
  localparam FILTER_LIFE = 1024 + 8;
  reg [10:0] filter_age_q[0:3];
  integer f;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (f = 0; f < 4; f = f + 1) filter_age_q[f] <= '0;
    end else begin
      for (f = 0; f < 4; f = f + 1) begin
        if (!filter_active[f]) filter_age_q[f] <= '0;
        else if (filter_age_q[f] != 11'h7ff) filter_age_q[f] <= filter_age_q[f] + 1'b1;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_filter
      a_filter_life :
      assert property (@(posedge clk) disable iff (!rst_n) filter_age_q[g] <= FILTER_LIFE);
    end
  endgenerate

  // One acknowledgment per batch
  a_ack_once :
  assert property (@(posedge clk) disable iff (!rst_n) inv_ack |-> batch_open_q);

endmodule

bind pst_l2slice pst_l2slice_sva #(
    .NUM_WAITERS(NUM_WAITERS),
    .NUM_REPLAYS(NUM_REPLAYS),
    .NUM_MSHRS  (NUM_MSHRS),
    .PROBE_DEPTH(PROBE_DEPTH)
) u_l2slice_sva (
    .clk(clk),
    .rst_n(rst_n),
    .sreq_valid(sreq_valid),
    .sreq(sreq),
    .ret_pre_valid(ret_pre_valid),
    .ret_pre_dest(ret_pre_dest),
    .ret_pre_mqid(ret_pre_mqid),
    .ret_valid(ret_valid),
    .ret_dest(ret_dest),
    .ret_mqid(ret_mqid),
    .ret_credit(ret_credit),
    .wreq_valid(wreq_valid),
    .wreq_ready(wreq_ready),
    .wreq(wreq),
    .wreq_withdraw(u_mshr.wq_withdraw),
    .wrsp_valid(wrsp_valid),
    .wrsp_mshr(wrsp_mshr),
    .sdn_bc_valid(sdn_bc_valid),
    .sdn_bc_first(sdn_bc_first),
    .inv_ack(inv_ack),
    .ret_cred(l2_ret_cred_q),
    .lk_s1(l2_lk_s1),
    .lk_s2(l2_lk_s2),
    .inq_count(l2_inq_count_q),
    .s3_valid(l2_lk_s3),
    .replay_grant(l2_replay_s0),
    .s3_attach(u_mshr.s3_attach),
    .s3_alloc(u_mshr.s3_alloc),
    .s3_park(u_mshr.s3_park),
    .s3_replay(l2_replay_s3),
    .s3_key_wait(u_mshr.ms_key_wait),
    .waiter_valid(u_mshr.wt_valid_q),
    .free_waiters(u_mshr.wt_free_cnt_q),
    .park_count(u_mshr.rp_count_q),
    .park_head(u_mshr.rp_head_q),
    .park_tail(u_mshr.rp_tail_q),
    .mshr_valid(u_mshr.ms_valid_q),
    .mshr_waiting(u_mshr.ms_waiting),
    .mshr_walking(u_mshr.ms_walking),
    .probe_count(u_inv.inv_pq_count_q),
    .filter_active(u_inv.inv_active)
);
