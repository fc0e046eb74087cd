// Crossbar delivery and order assertions

module pst_xbar_once_sva (
    clk,
    rst_n,
    l1_mreq_valid,
    l1_mreq_ready,
    l1_mreq,
    sreq_valid,
    sreq,
    sdn_bc_valid,
    ret_pre_valid,
    ret_pre_dest,
    ret_pre_mqid,
    ret_valid,
    ret_rec,
    notice_valid,
    notice_mqid,
    fill_valid,
    fill_mqid,
    fill_rec
);

  parameter NUM_CORES = 8;
  parameter NUM_SLICES = 4;

  `include "pst_defs.vh"

  localparam NUM_TLBS = 2 * NUM_CORES;
  localparam HASH_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam SLOTS = XBAR_RET_CREDITS;
  localparam RET_BOUND = XBAR_RET_CREDITS * NUM_SLICES;
  localparam [SREQ_W-1:0] SREQ_MARK = {{(SREQ_W - 1) {1'b0}}, 1'b1} << (SREQ_MREQ_LSB + MREQ_MARK_LSB);

  input clk;
  input rst_n;
  input [NUM_TLBS-1:0] l1_mreq_valid;
  input [NUM_TLBS-1:0] l1_mreq_ready;
  input [NUM_TLBS*MREQ_W-1:0] l1_mreq;
  input [NUM_SLICES-1:0] sreq_valid;
  input [NUM_SLICES*SREQ_W-1:0] sreq;
  input sdn_bc_valid;
  input [NUM_SLICES-1:0] ret_pre_valid;
  input [NUM_SLICES*TLB_ID_W-1:0] ret_pre_dest;
  input [NUM_SLICES*MQ_ID_W-1:0] ret_pre_mqid;
  input [NUM_SLICES-1:0] ret_valid;
  input [NUM_SLICES*RREC_W-1:0] ret_rec;
  input [NUM_TLBS-1:0] notice_valid;
  input [NUM_TLBS*MQ_ID_W-1:0] notice_mqid;
  input [NUM_TLBS-1:0] fill_valid;
  input [NUM_TLBS*MQ_ID_W-1:0] fill_mqid;
  input [NUM_TLBS*RREC_W-1:0] fill_rec;

  function automatic [HASH_W-1:0] slice_of(input [PN_W-1:0] vpn);
    slice_of = '0;
    if (NUM_SLICES > 1) for (int i = 0; i < PN_W; i++) slice_of[i%HASH_W] ^= vpn[i];
  endfunction

  function automatic int next_slot(input int slot);
    next_slot = (slot == SLOTS) ? 0 : slot + 1;
  endfunction

  // Hash each taken request once
  logic [HASH_W-1:0] req_slice[NUM_TLBS];

  always_comb begin
    for (int t = 0; t < NUM_TLBS; t++) begin
      req_slice[t] = slice_of(l1_mreq[t*MREQ_W+MREQ_VPN_LSB+:PN_W]);
    end
  end

  // Requests taken for each slice in this cycle
  logic [NUM_SLICES-1:0] taken;
  logic [NUM_SLICES-1:0] taken_twice;
  logic [SREQ_W-1:0] taken_req[NUM_SLICES];

  always_comb begin
    taken = '0;
    taken_twice = '0;
    for (int s = 0; s < NUM_SLICES; s++) taken_req[s] = '0;
    for (int t = 0; t < NUM_TLBS; t++) begin
      if (l1_mreq_valid[t] && l1_mreq_ready[t]) begin
        taken_twice[req_slice[t]] = taken_twice[req_slice[t]] || taken[req_slice[t]];
        taken[req_slice[t]] = 1'b1;
        taken_req[req_slice[t]] = {t[TLB_ID_W-1:0], l1_mreq[t*MREQ_W+:MREQ_W]};
      end
    end
  end

  logic [NUM_SLICES-1:0] taken_q;
  logic [SREQ_W-1:0] taken_req_q[NUM_SLICES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken_q <= '0;
    else taken_q <= taken;
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) taken_req_q[s] <= taken_req[s];
  end

  // Returns waiting in each slice's slots, in a ring from head_q. Each slot
  // keeps the cycle of its announcement, so only the head is aged.
  logic [TLB_ID_W-1:0] q_dest[NUM_SLICES][SLOTS+1];
  logic [MQ_ID_W-1:0] q_mqid[NUM_SLICES][SLOTS+1];
  longint q_stamp[NUM_SLICES][SLOTS+1];
  logic q_ok[NUM_SLICES][SLOTS+1];
  logic [RREC_W-1:0] q_rec[NUM_SLICES][SLOTS+1];
  int head_q[NUM_SLICES];
  int q_count[NUM_SLICES];
  logic [NUM_SLICES-1:0] rec_due_q;
  int rec_slot_q[NUM_SLICES];
  longint cycle_q;

  // Fill due at each TLB in the next cycle
  logic [NUM_TLBS-1:0] due_q;
  logic [NUM_TLBS-1:0] due_ok_q;
  logic [RREC_W-1:0] due_rec_q[NUM_TLBS];
  logic [MQ_ID_W-1:0] due_mqid_q[NUM_TLBS];
  logic [NUM_TLBS-1:0] unmatched_q;
  logic [NUM_SLICES-1:0] late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        head_q[s] <= 0;
        q_count[s] <= 0;
        rec_slot_q[s] <= 0;
      end
      rec_due_q <= '0;
      cycle_q <= 0;
      due_q <= '0;
      unmatched_q <= '0;
      late_q <= '0;
    end else begin : b_track
      logic [NUM_SLICES-1:0] popped;
      int head[NUM_SLICES];
      int count[NUM_SLICES];
      popped = '0;
      unmatched_q <= '0;
      late_q <= '0;
      due_q <= '0;
      cycle_q <= cycle_q + 1;
      for (int s = 0; s < NUM_SLICES; s++) begin
        head[s]  = head_q[s];
        count[s] = q_count[s];
      end

      // Match every notice with the head of one slice
      if (notice_valid != '0) begin
        for (int t = 0; t < NUM_TLBS; t++) begin
          if (notice_valid[t]) begin : b_notice
            bit found;
            found = 1'b0;
            for (int s = 0; s < NUM_SLICES; s++) begin
              if (!found && !popped[s] && count[s] > 0 && q_dest[s][head[s]] == t &&
                  q_mqid[s][head[s]] == notice_mqid[t*MQ_ID_W+:MQ_ID_W]) begin
                found = 1'b1;
                popped[s] = 1'b1;
                due_q[t] <= 1'b1;
                due_mqid_q[t] <= q_mqid[s][head[s]];
                due_ok_q[t] <= (rec_due_q[s] && rec_slot_q[s] == head[s]) ? ret_valid[s] :
                    q_ok[s][head[s]];
                due_rec_q[t] <= (rec_due_q[s] && rec_slot_q[s] == head[s]) ?
                    ret_rec[s*RREC_W+:RREC_W] : q_rec[s][head[s]];
              end
            end
            if (!found) unmatched_q[t] <= 1'b1;
          end
        end
      end

      // Pop, store the record of the previous announcement, check the oldest and push
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (rec_due_q[s]) begin
          q_ok[s][rec_slot_q[s]]  <= ret_valid[s];
          q_rec[s][rec_slot_q[s]] <= ret_rec[s*RREC_W+:RREC_W];
        end
        if (popped[s]) begin
          head[s]  = next_slot(head[s]);
          count[s] = count[s] - 1;
        end
        if (count[s] > 0 && cycle_q - q_stamp[s][head[s]] >= RET_BOUND) late_q[s] <= 1'b1;
        rec_due_q[s] <= 1'b0;
        if (ret_pre_valid[s] && count[s] < SLOTS + 1) begin : b_push
          int tail;
          tail = head[s] + count[s];
          if (tail > SLOTS) tail = tail - (SLOTS + 1);
          q_dest[s][tail] <= ret_pre_dest[s*TLB_ID_W+:TLB_ID_W];
          q_mqid[s][tail] <= ret_pre_mqid[s*MQ_ID_W+:MQ_ID_W];
          q_stamp[s][tail] <= cycle_q;
          rec_due_q[s] <= 1'b1;
          rec_slot_q[s] <= tail;
          count[s] = count[s] + 1;
        end
        head_q[s]  <= head[s];
        q_count[s] <= count[s];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_slice
      // Every taken request reaches its slice once, in the next cycle
      a_one_per_slice :
      assert property (@(posedge clk) disable iff (!rst_n) !taken_twice[g]);
      a_delivered :
      assert property (@(posedge clk) disable iff (!rst_n) sreq_valid[g] == taken_q[g]);
      a_payload :
      assert property (@(posedge clk) disable iff (!rst_n)
          sreq_valid[g] |-> (sreq[g*SREQ_W+:SREQ_W] & ~SREQ_MARK) == (taken_req_q[g] & ~SREQ_MARK));

      // The mark leaves as taken, or set by a broadcast in the register's cycle
      a_sreq_crossed :
      assert property (@(posedge clk) disable iff (!rst_n)
          sreq_valid[g] |-> sreq[g*SREQ_W+SREQ_MREQ_LSB+MREQ_MARK_LSB] ==
          (taken_req_q[g][SREQ_MREQ_LSB+MREQ_MARK_LSB] || sdn_bc_valid));

      // Returns of a slice leave in order, each within its bound
      a_ret_bound :
      assert property (@(posedge clk) disable iff (!rst_n) !late_q[g]);
    end

    for (g = 0; g < NUM_TLBS; g = g + 1) begin : g_tlb
      // Every notice is the oldest waiting return of one slice
      a_notice_head :
      assert property (@(posedge clk) disable iff (!rst_n) !unmatched_q[g]);

      // The fill carries that return's record, or is absent if cancelled
      a_fill_ok :
      assert property (@(posedge clk) disable iff (!rst_n) due_q[g] |-> fill_valid[g] == due_ok_q[g]);
      a_fill_rec :
      assert property (@(posedge clk) disable iff (!rst_n) due_q[g] && due_ok_q[g] |->
          fill_mqid[g*MQ_ID_W+:MQ_ID_W] == due_mqid_q[g] &&
          fill_rec[g*RREC_W+:RREC_W] == due_rec_q[g]);
    end
  endgenerate

endmodule

bind pst_xbar pst_xbar_once_sva #(
    .NUM_CORES (NUM_CORES),
    .NUM_SLICES(NUM_SLICES)
) u_xbar_once_sva (
    .clk(clk),
    .rst_n(rst_n),
    .l1_mreq_valid(l1_mreq_valid),
    .l1_mreq_ready(l1_mreq_ready),
    .l1_mreq(l1_mreq),
    .sreq_valid(sreq_valid),
    .sreq(sreq),
    .sdn_bc_valid(sdn_bc_valid),
    .ret_pre_valid(ret_pre_valid),
    .ret_pre_dest(ret_pre_dest),
    .ret_pre_mqid(ret_pre_mqid),
    .ret_valid(ret_valid),
    .ret_rec(ret_rec),
    .notice_valid(notice_valid),
    .notice_mqid(notice_mqid),
    .fill_valid(fill_valid),
    .fill_mqid(fill_mqid),
    .fill_rec(fill_rec)
);
