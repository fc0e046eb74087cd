// Equivalence miter of mutation row 28

module pst_row28_miter (
    clk,
    rst_n,
    l1_mreq_valid,
    l1_mreq,
    sreq_credit,
    ret_pre_valid,
    ret_pre_dest,
    ret_pre_mqid,
    ret_valid,
    ret_dest,
    ret_mqid,
    ret_rec,
    sdn_epoch,
    sdn_bc_valid
);

  parameter NUM_CORES = 8;
  parameter NUM_SLICES = 4;

  `include "pst_defs.vh"

  localparam NUM_TLBS = 2 * NUM_CORES;
  localparam SLOTS = XBAR_RET_CREDITS;

  input clk;
  input rst_n;
  input [NUM_TLBS-1:0] l1_mreq_valid;
  input [NUM_TLBS*MREQ_W-1:0] l1_mreq;
  input [NUM_SLICES-1:0] sreq_credit;
  input [NUM_SLICES-1:0] ret_pre_valid;
  input [NUM_SLICES*TLB_ID_W-1:0] ret_pre_dest;
  input [NUM_SLICES*MQ_ID_W-1:0] ret_pre_mqid;
  input [NUM_SLICES-1:0] ret_valid;
  input [NUM_SLICES*TLB_ID_W-1:0] ret_dest;
  input [NUM_SLICES*MQ_ID_W-1:0] ret_mqid;
  input [NUM_SLICES*RREC_W-1:0] ret_rec;
  input [EPOCH_W-1:0] sdn_epoch;
  input sdn_bc_valid;

  // Both copies see the same inputs
  wire [NUM_TLBS-1:0] gold_mreq_ready;
  wire [NUM_SLICES-1:0] gold_sreq_valid;
  wire [NUM_SLICES*SREQ_W-1:0] gold_sreq;
  wire [NUM_SLICES-1:0] gold_ret_credit;
  wire [NUM_TLBS-1:0] gold_notice_valid;
  wire [NUM_TLBS*MQ_ID_W-1:0] gold_notice_mqid;
  wire [NUM_TLBS-1:0] gold_fill_valid;
  wire [NUM_TLBS*MQ_ID_W-1:0] gold_fill_mqid;
  wire [NUM_TLBS*RREC_W-1:0] gold_fill_rec;
  wire gold_old_fill;

  wire [NUM_TLBS-1:0] gate_mreq_ready;
  wire [NUM_SLICES-1:0] gate_sreq_valid;
  wire [NUM_SLICES*SREQ_W-1:0] gate_sreq;
  wire [NUM_SLICES-1:0] gate_ret_credit;
  wire [NUM_TLBS-1:0] gate_notice_valid;
  wire [NUM_TLBS*MQ_ID_W-1:0] gate_notice_mqid;
  wire [NUM_TLBS-1:0] gate_fill_valid;
  wire [NUM_TLBS*MQ_ID_W-1:0] gate_fill_mqid;
  wire [NUM_TLBS*RREC_W-1:0] gate_fill_rec;
  wire gate_old_fill;

  pst_xbar #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .l1_mreq_valid(l1_mreq_valid),
      .l1_mreq_ready(gold_mreq_ready),
      .l1_mreq(l1_mreq),
      .sreq_valid(gold_sreq_valid),
      .sreq(gold_sreq),
      .sreq_credit(sreq_credit),
      .ret_pre_valid(ret_pre_valid),
      .ret_pre_dest(ret_pre_dest),
      .ret_pre_mqid(ret_pre_mqid),
      .ret_valid(ret_valid),
      .ret_dest(ret_dest),
      .ret_mqid(ret_mqid),
      .ret_rec(ret_rec),
      .ret_credit(gold_ret_credit),
      .notice_valid(gold_notice_valid),
      .notice_mqid(gold_notice_mqid),
      .fill_valid(gold_fill_valid),
      .fill_mqid(gold_fill_mqid),
      .fill_rec(gold_fill_rec),
      .sdn_epoch(sdn_epoch),
      .sdn_bc_valid(sdn_bc_valid),
      .old_fill(gold_old_fill)
  );

  pst_xbar_mutant #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) gate (
      .clk(clk),
      .rst_n(rst_n),
      .l1_mreq_valid(l1_mreq_valid),
      .l1_mreq_ready(gate_mreq_ready),
      .l1_mreq(l1_mreq),
      .sreq_valid(gate_sreq_valid),
      .sreq(gate_sreq),
      .sreq_credit(sreq_credit),
      .ret_pre_valid(ret_pre_valid),
      .ret_pre_dest(ret_pre_dest),
      .ret_pre_mqid(ret_pre_mqid),
      .ret_valid(ret_valid),
      .ret_dest(ret_dest),
      .ret_mqid(ret_mqid),
      .ret_rec(ret_rec),
      .ret_credit(gate_ret_credit),
      .notice_valid(gate_notice_valid),
      .notice_mqid(gate_notice_mqid),
      .fill_valid(gate_fill_valid),
      .fill_mqid(gate_fill_mqid),
      .fill_rec(gate_fill_rec),
      .sdn_epoch(sdn_epoch),
      .sdn_bc_valid(sdn_bc_valid),
      .old_fill(gate_old_fill)
  );

  // Compare every output
  wire outputs_equal = gold_mreq_ready == gate_mreq_ready && gold_sreq_valid == gate_sreq_valid &&
      gold_sreq == gate_sreq && gold_ret_credit == gate_ret_credit &&
      gold_notice_valid == gate_notice_valid && gold_notice_mqid == gate_notice_mqid &&
      gold_fill_valid == gate_fill_valid && gold_fill_mqid == gate_fill_mqid &&
      gold_fill_rec == gate_fill_rec && gold_old_fill == gate_old_fill;

  // Compare every register. The notice's slice may differ only while no
  // notice is held, which is the claim under proof, and this makes the
  // comparison inductive in one step.
  reg state_equal;
  reg payload_equal;

  always @* begin : b_state
    integer s;
    integer t;
    integer k;

    payload_equal = 1'b1;
    state_equal = gold.xbar_sreq_valid_q == gate.xbar_sreq_valid_q &&
        gold.xbar_slot_ok_q == gate.xbar_slot_ok_q &&
        gold.xbar_slot_held_q == gate.xbar_slot_held_q &&
        gold.xbar_rec_due_q == gate.xbar_rec_due_q && gold.xbar_won_q == gate.xbar_won_q &&
        gold.xbar_won_bypass_q == gate.xbar_won_bypass_q &&
        gold.xbar_notice_valid_q == gate.xbar_notice_valid_q &&
        gold.xbar_fill_valid_q == gate.xbar_fill_valid_q &&
        gold.xbar_ret_credit_q == gate.xbar_ret_credit_q;
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      state_equal = state_equal && gold.xbar_inq_credit_q[s] == gate.xbar_inq_credit_q[s] &&
          gold.xbar_req_ptr_q[s] == gate.xbar_req_ptr_q[s] &&
          gold.xbar_slot_head_q[s] == gate.xbar_slot_head_q[s] &&
          gold.xbar_slot_tail_q[s] == gate.xbar_slot_tail_q[s] &&
          gold.xbar_slot_count_q[s] == gate.xbar_slot_count_q[s] &&
          gold.xbar_rec_slot_q[s] == gate.xbar_rec_slot_q[s] &&
          gold.xbar_won_slot_q[s] == gate.xbar_won_slot_q[s];
      payload_equal = payload_equal && gold.xbar_sreq_q[s] == gate.xbar_sreq_q[s];
    end
    for (k = 0; k < NUM_SLICES * SLOTS; k = k + 1) begin
      payload_equal = payload_equal && gold.xbar_slot_dest_q[k] == gate.xbar_slot_dest_q[k] &&
          gold.xbar_slot_mqid_q[k] == gate.xbar_slot_mqid_q[k] &&
          gold.xbar_slot_rec_q[k] == gate.xbar_slot_rec_q[k];
    end
    for (t = 0; t < NUM_TLBS; t = t + 1) begin
      state_equal = state_equal && gold.xbar_ret_ptr_q[t] == gate.xbar_ret_ptr_q[t] &&
          (!gold.xbar_notice_valid_q[t] ||
           gold.xbar_notice_slice_q[t] == gate.xbar_notice_slice_q[t]);
      payload_equal = payload_equal && gold.xbar_notice_mqid_q[t] == gate.xbar_notice_mqid_q[t] &&
          gold.xbar_fill_mqid_q[t] == gate.xbar_fill_mqid_q[t] &&
          gold.xbar_fill_rec_q[t] == gate.xbar_fill_rec_q[t];
    end
  end

  // Start both copies in reset with the same contents in the flops that
  // have no reset. The comparison then holds in the first cycle too, and it
  // is asserted in every cycle so that the induction can assume it whole.
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!rst_n && payload_equal);
    assert (outputs_equal && state_equal && payload_equal);
  end

endmodule
