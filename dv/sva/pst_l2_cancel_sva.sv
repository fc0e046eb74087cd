// L2 slice cancellation assertions

module pst_l2_cancel_sva (
    clk,
    rst_n,
    l1_orphan,
    sreq_valid,
    sreq,
    ret_pre_valid,
    ret_pre_dest,
    ret_pre_mqid,
    ret_valid,
    ret_dest,
    ret_mqid,
    ret_rec,
    wreq_valid,
    wreq_ready,
    wreq,
    wrsp_valid,
    wrsp_mshr,
    wcancel,
    sdn_bc_valid,
    lk_s2,
    req_s2,
    mshr_valid,
    mshr_cancel,
    waiter_valid,
    waiter_mshr,
    waiter_dest,
    waiter_mqid,
    s3_merge,
    merge_idx,
    fill_write,
    fill_idx,
    park_count,
    park_head_req,
    park_pop
);

  parameter NUM_CORES = 8;
  parameter NUM_MSHRS = 8;
  parameter NUM_WAITERS = 16;
  parameter NUM_REPLAYS = 4;

  // Cycles that one replay can wait for S0 and a return credit, as the
  // slice checker takes them, and the S0 slots that one broadcast cycle can
  // take from it (its probe and the fill it holds back)
  parameter REPLAY_LIMIT = 16;
  parameter BC_SLOTS = 2;

  `include "pst_defs.vh"

  localparam ORPHAN_W = 2 * NUM_CORES * MQ_ENTRIES;
  localparam ID_W = TLB_ID_W + MQ_ID_W;
  localparam NUM_IDS = 1 << ID_W;
  localparam MS_W = $clog2(NUM_MSHRS);
  localparam RP_CNT_W = $clog2(NUM_REPLAYS + 1);

  // A dead head waits for a replay of its own that is in flight, then for
  // one replay slot, and then passes S0 to S2
  localparam DEAD_HEAD_LIMIT = 3 + REPLAY_LIMIT + 3;

  input clk;
  input rst_n;
  input [ORPHAN_W-1:0] l1_orphan;
  input sreq_valid;
  input [SREQ_W-1:0] sreq;
  input ret_pre_valid;
  input [TLB_ID_W-1:0] ret_pre_dest;
  input [MQ_ID_W-1:0] ret_pre_mqid;
  input ret_valid;
  input [TLB_ID_W-1:0] ret_dest;
  input [MQ_ID_W-1:0] ret_mqid;
  input [RREC_W-1:0] ret_rec;
  input wreq_valid;
  input wreq_ready;
  input [WREQ_W-1:0] wreq;
  input wrsp_valid;
  input [MSHR_ID_W-1:0] wrsp_mshr;
  input [MSHR_SLOTS-1:0] wcancel;
  input sdn_bc_valid;
  input lk_s2;
  input [SREQ_W-1:0] req_s2;
  input [NUM_MSHRS-1:0] mshr_valid;
  input [NUM_MSHRS-1:0] mshr_cancel;
  input [NUM_WAITERS-1:0] waiter_valid;
  input [MS_W-1:0] waiter_mshr[0:NUM_WAITERS-1];
  input [TLB_ID_W-1:0] waiter_dest[0:NUM_WAITERS-1];
  input [MQ_ID_W-1:0] waiter_mqid[0:NUM_WAITERS-1];
  input s3_merge;
  input [MS_W-1:0] merge_idx;
  input fill_write;
  input [MS_W-1:0] fill_idx;
  input [RP_CNT_W-1:0] park_count;
  input [SREQ_W-1:0] park_head_req;
  input park_pop;

  function automatic [ID_W-1:0] id_of(input [SREQ_W-1:0] req);
    id_of = {req[SREQ_SRC_LSB+:TLB_ID_W], req[SREQ_MREQ_LSB+MREQ_MQID_LSB+:MQ_ID_W]};
  endfunction

  // Register the orphan bits as the slice does
  logic [NUM_IDS-1:0] orphan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) orphan_q <= '0;
    else orphan_q <= NUM_IDS'(l1_orphan);
  end

  // Requests accepted and not yet answered, CANCELLED answers included
  logic [NUM_IDS-1:0] open_q;
  wire [ID_W-1:0] sreq_id = id_of(sreq);
  wire [ID_W-1:0] pre_id = {ret_pre_dest, ret_pre_mqid};
  wire [ID_W-1:0] ret_id = {ret_dest, ret_mqid};
  wire ret_cancelled = ret_valid && ret_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_CANCELLED;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= '0;
    else begin
      if (ret_valid) open_q[ret_id] <= 1'b0;
      if (sreq_valid) open_q[sreq_id] <= 1'b1;
    end
  end

  // Answer every accepted request exactly once
  a_cancel_req_free :
  assert property (@(posedge clk) disable iff (!rst_n) sreq_valid |-> !open_q[sreq_id])
  else $error("%m: request %0h accepted while its ID is open", sreq_id);
  a_cancel_ret_open :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> open_q[ret_id])
  else $error("%m: return to %0h, which has no open request", ret_id);

  // Give CANCELLED only to a dead request, and to every answer of one
  a_cancel_only_dead :
  assert property (@(posedge clk) disable iff (!rst_n) ret_cancelled |-> orphan_q[ret_id])
  else $error("%m: CANCELLED to %0h, whose orphan bit is clear", ret_id);
  a_cancel_dead_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_pre_valid && orphan_q[pre_id] |=> ret_cancelled)
  else $error("%m: dead request answered with a result");

  // Answer a dead lookup at S2
  a_cancel_s2 :
  assert property (@(posedge clk) disable iff (!rst_n) lk_s2 && orphan_q[id_of(
      req_s2
  )] |-> ret_pre_valid && pre_id == id_of(
      req_s2
  ))
  else $error("%m: dead lookup %0h not answered at S2", id_of(req_s2));

  // The environment never brings a bit of an earlier request to a new one,
  // and lowers a bit only after the answer. A bit can rise after the return
  // has left the slice, while the fill is still on its way to the L1.
  a_cancel_env_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) sreq_valid |-> !orphan_q[sreq_id])
  else $error("%m: request %0h arrives with its orphan bit set", sreq_id);
  a_cancel_env_fall :
  assert property (@(posedge clk) disable iff (!rst_n) (~orphan_q & $past(
      orphan_q
  ) & open_q & $past(
      open_q
  )) == '0);

  // Walk cancels: only for an accepted walk of a busy MSHR, never beside a
  // walk request of that MSHR, and held until the MSHR frees
  logic [NUM_MSHRS-1:0] walk_open_q;
  wire  [MSHR_ID_W-1:0] wreq_id = wreq[MREQ_MQID_LSB+:MSHR_ID_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_open_q <= '0;
    else begin
      if (wrsp_valid && wrsp_mshr < NUM_MSHRS) walk_open_q[wrsp_mshr] <= 1'b0;
      if (wreq_valid && wreq_ready && wreq_id < NUM_MSHRS) walk_open_q[wreq_id] <= 1'b1;
    end
  end

  a_wcancel_slots :
  assert property (@(posedge clk) disable iff (!rst_n) (wcancel >> NUM_MSHRS) == '0);

  genvar g;

  generate
    for (g = 0; g < NUM_MSHRS; g = g + 1) begin : g_mshr
      a_wcancel_no_wreq :
      assert property (@(posedge clk) disable iff (!rst_n)
          wcancel[g] |-> !(wreq_valid && wreq_id == g))
      else $error("%m: walk request of MSHR %0d beside its cancel", g);
      a_wcancel_rise :
      assert property (@(posedge clk) disable iff (!rst_n) wcancel[g] && !$past(
          wcancel[g]
      ) |-> walk_open_q[g] && mshr_cancel[g])
      else $error("%m: cancel of MSHR %0d, which has no accepted walk", g);
      a_wcancel_fall :
      assert property (@(posedge clk) disable iff (!rst_n) !wcancel[g] && $past(
          wcancel[g]
      ) |-> !mshr_valid[g])
      else $error("%m: cancel of MSHR %0d dropped before it freed", g);
      a_wcancel_free :
      assert property (@(posedge clk) disable iff (!rst_n) !mshr_valid[g] |-> !wcancel[g]);
    end
  endgenerate

  // A cancelled MSHR holds only dead waiters, takes no merge and writes
  // nothing
  logic live_in_cancelled;

  always_comb begin
    live_in_cancelled = 1'b0;
    for (int w = 0; w < NUM_WAITERS; w++) begin
      if (waiter_valid[w] && mshr_cancel[waiter_mshr[w]] &&
          !orphan_q[{waiter_dest[w], waiter_mqid[w]}])
        live_in_cancelled = 1'b1;
    end
  end

  a_cancel_no_live :
  assert property (@(posedge clk) disable iff (!rst_n) !live_in_cancelled)
  else $error("%m: live waiter in a cancelled MSHR");
  a_cancel_no_merge :
  assert property (@(posedge clk) disable iff (!rst_n) s3_merge |-> !mshr_cancel[merge_idx])
  else $error("%m: merge into cancelled MSHR %0d", merge_idx);
  a_cancel_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write |-> !mshr_cancel[fill_idx])
  else $error("%m: cancelled MSHR %0d writes the array", fill_idx);

  // A dead head of the park queue leaves within its bound, widened for
  // every broadcast cycle while it waits
  logic [31:0] head_age_q;
  logic [31:0] head_bc_q;
  wire head_dead = park_count != '0 && orphan_q[id_of(park_head_req)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_age_q <= '0;
      head_bc_q  <= '0;
    end else if (!head_dead || park_pop) begin
      head_age_q <= '0;
      head_bc_q  <= '0;
    end else begin
      head_age_q <= head_age_q + 1;
      if (sdn_bc_valid) head_bc_q <= head_bc_q + 1;
    end
  end

  a_cancel_head_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_age_q <= DEAD_HEAD_LIMIT + BC_SLOTS * head_bc_q)
  else $error("%m: dead park head waited %0d cycles", head_age_q);

  // Reach the cancel paths
  c_cancel_s2 :
  cover property (@(posedge clk) disable iff (!rst_n) lk_s2 && orphan_q[id_of(req_s2)]);
  c_cancel_walk :
  cover property (@(posedge clk) disable iff (!rst_n) wcancel != '0 && wrsp_valid);

endmodule

bind pst_l2slice pst_l2_cancel_sva #(
    .NUM_CORES  (NUM_CORES),
    .NUM_MSHRS  (NUM_MSHRS),
    .NUM_WAITERS(NUM_WAITERS),
    .NUM_REPLAYS(NUM_REPLAYS)
) u_cancel_sva (
    .clk(clk),
    .rst_n(rst_n),
    .l1_orphan(l1_orphan),
    .sreq_valid(sreq_valid),
    .sreq(sreq),
    .ret_pre_valid(ret_pre_valid),
    .ret_pre_dest(ret_pre_dest),
    .ret_pre_mqid(ret_pre_mqid),
    .ret_valid(ret_valid),
    .ret_dest(ret_dest),
    .ret_mqid(ret_mqid),
    .ret_rec(ret_rec),
    .wreq_valid(wreq_valid),
    .wreq_ready(wreq_ready),
    .wreq(wreq),
    .wrsp_valid(wrsp_valid),
    .wrsp_mshr(wrsp_mshr),
    .wcancel(wcancel),
    .sdn_bc_valid(sdn_bc_valid),
    .lk_s2(l2_lk_s2),
    .req_s2(l2_req_s2),
    .mshr_valid(u_mshr.ms_valid_q),
    .mshr_cancel(u_mshr.ms_cancel_q),
    .waiter_valid(u_mshr.wt_valid_q),
    .waiter_mshr(u_mshr.wt_mshr_q),
    .waiter_dest(u_mshr.wt_dest_q),
    .waiter_mqid(u_mshr.wt_mqid_q),
    .s3_merge(u_mshr.s3_merge),
    .merge_idx(u_mshr.ms_match_idx),
    .fill_write(l2_fill_s0),
    .fill_idx(u_mshr.fl_idx_q),
    .park_count(u_mshr.rp_count_q),
    .park_head_req(u_mshr.rp_head_req),
    .park_pop(u_mshr.rp_pop)
);
