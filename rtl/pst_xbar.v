// Miss crossbar

module pst_xbar (
    clk,
    rst_n,
    l1_mreq_valid,
    l1_mreq_ready,
    l1_mreq,
    sreq_valid,
    sreq,
    sreq_credit,
    ret_pre_valid,
    ret_pre_dest,
    ret_pre_mqid,
    ret_valid,
    ret_dest,
    ret_mqid,
    ret_rec,
    ret_credit,
    notice_valid,
    notice_mqid,
    fill_valid,
    fill_mqid,
    fill_rec,
    sdn_epoch,
    sdn_bc_valid,
    old_fill
);

  parameter NUM_CORES = 8;
  parameter NUM_SLICES = 4;

  `include "pst_defs.vh"

  localparam NUM_TLBS = 2 * NUM_CORES;
  localparam HASH_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam SLICE_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam TLB_W = (NUM_TLBS > 1) ? $clog2(NUM_TLBS) : 1;
  localparam SLOTS = XBAR_RET_CREDITS;
  localparam SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam INQ_CNT_W = $clog2(SLICE_INQ_DEPTH + 1);

  input clk;
  input rst_n;

  input [NUM_TLBS-1:0] l1_mreq_valid;
  output [NUM_TLBS-1:0] l1_mreq_ready;
  input [NUM_TLBS*MREQ_W-1:0] l1_mreq;

  output [NUM_SLICES-1:0] sreq_valid;
  output [NUM_SLICES*SREQ_W-1:0] sreq;
  input [NUM_SLICES-1:0] sreq_credit;

  input [NUM_SLICES-1:0] ret_pre_valid;
  input [NUM_SLICES*TLB_ID_W-1:0] ret_pre_dest;
  input [NUM_SLICES*MQ_ID_W-1:0] ret_pre_mqid;
  input [NUM_SLICES-1:0] ret_valid;
  // Repeat the notice fields, checked by the bound assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  input [NUM_SLICES*TLB_ID_W-1:0] ret_dest;
  input [NUM_SLICES*MQ_ID_W-1:0] ret_mqid;
  /* verilator lint_on UNUSEDSIGNAL */
  input [NUM_SLICES*RREC_W-1:0] ret_rec;
  output [NUM_SLICES-1:0] ret_credit;

  output [NUM_TLBS-1:0] notice_valid;
  output [NUM_TLBS*MQ_ID_W-1:0] notice_mqid;
  output [NUM_TLBS-1:0] fill_valid;
  output [NUM_TLBS*MQ_ID_W-1:0] fill_mqid;
  output [NUM_TLBS*RREC_W-1:0] fill_rec;

  input [EPOCH_W-1:0] sdn_epoch;
  input sdn_bc_valid;
  output old_fill;

  localparam [TLB_W-1:0] LAST_TLB = NUM_TLBS[TLB_W-1:0] - 1'b1;
  localparam [SLICE_W-1:0] LAST_SLICE = NUM_SLICES[SLICE_W-1:0] - 1'b1;

  // Flat index of a return slot
  function automatic integer slot_index;
    input integer slice_index;
    input [SLOT_W-1:0] slot;
    begin
      slot_index = slice_index * SLOTS + {{(32 - SLOT_W) {1'b0}}, slot};
    end
  endfunction

  // Slice of a 4 KiB VPN
  function automatic [HASH_W-1:0] xbar_hash;
    input [PN_W-1:0] vpn;
    integer bit_index;
    reg [HASH_W-1:0] fold;
    begin
      fold = {HASH_W{1'b0}};
      if (NUM_SLICES > 1) begin
        for (bit_index = 0; bit_index < PN_W; bit_index = bit_index + 1) begin
          fold[bit_index%HASH_W] = fold[bit_index%HASH_W] ^ vpn[bit_index];
        end
      end
      xbar_hash = fold;
    end
  endfunction

  // Request path state
  reg [NUM_SLICES-1:0] xbar_sreq_valid_q;
  reg [SREQ_W-1:0] xbar_sreq_q[0:NUM_SLICES-1];
  reg [INQ_CNT_W-1:0] xbar_inq_credit_q[0:NUM_SLICES-1];
  reg [TLB_W-1:0] xbar_req_ptr_q[0:NUM_SLICES-1];

  // Return path state
  reg [TLB_ID_W-1:0] xbar_slot_dest_q[0:NUM_SLICES*SLOTS-1];
  reg [MQ_ID_W-1:0] xbar_slot_mqid_q[0:NUM_SLICES*SLOTS-1];
  reg [RREC_W-1:0] xbar_slot_rec_q[0:NUM_SLICES*SLOTS-1];
  reg [NUM_SLICES*SLOTS-1:0] xbar_slot_ok_q;
  reg [NUM_SLICES*SLOTS-1:0] xbar_slot_held_q;
  reg [SLOT_W-1:0] xbar_slot_head_q[0:NUM_SLICES-1];
  reg [SLOT_W-1:0] xbar_slot_tail_q[0:NUM_SLICES-1];
  reg [SLOT_CNT_W-1:0] xbar_slot_count_q[0:NUM_SLICES-1];
  reg [NUM_SLICES-1:0] xbar_rec_due_q;
  reg [SLOT_W-1:0] xbar_rec_slot_q[0:NUM_SLICES-1];
  reg [SLICE_W-1:0] xbar_ret_ptr_q[0:NUM_TLBS-1];
  reg [NUM_SLICES-1:0] xbar_won_q;
  reg [NUM_SLICES-1:0] xbar_won_bypass_q;
  reg [SLOT_W-1:0] xbar_won_slot_q[0:NUM_SLICES-1];
  reg [NUM_TLBS-1:0] xbar_notice_valid_q;
  reg [MQ_ID_W-1:0] xbar_notice_mqid_q[0:NUM_TLBS-1];
  reg [SLICE_W-1:0] xbar_notice_slice_q[0:NUM_TLBS-1];
  reg [NUM_TLBS-1:0] xbar_fill_valid_q;
  reg [MQ_ID_W-1:0] xbar_fill_mqid_q[0:NUM_TLBS-1];
  reg [RREC_W-1:0] xbar_fill_rec_q[0:NUM_TLBS-1];
  reg [NUM_SLICES-1:0] xbar_ret_credit_q;

  // Request arbitration
  reg [NUM_TLBS-1:0] xbar_req_grant[0:NUM_SLICES-1];
  reg [NUM_SLICES-1:0] xbar_req_any;
  reg [TLB_W-1:0] xbar_req_win[0:NUM_SLICES-1];
  reg [NUM_TLBS-1:0] xbar_mreq_ready_c;

  // Grant nothing in reset, because the credits reset to a full queue and
  // would otherwise raise a ready there
  reg xbar_live_q;

  reg [NUM_TLBS-1:0] req_vec;
  reg found_hi;
  reg found_lo;
  reg [TLB_W-1:0] pick_hi;
  reg [TLB_W-1:0] pick_lo;

  always @* begin : b_req_arb
    integer s;
    integer t;
    integer k;

    xbar_mreq_ready_c = {NUM_TLBS{1'b0}};
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      // Collect requesters that hash to this slice
      for (t = 0; t < NUM_TLBS; t = t + 1) begin
        req_vec[t] = l1_mreq_valid[t] &&
            (xbar_hash(l1_mreq[t*MREQ_W+MREQ_VPN_LSB+:PN_W]) == s[HASH_W-1:0]);
      end

      // Pick round robin from the pointer
      found_hi = 1'b0;
      found_lo = 1'b0;
      pick_hi  = {TLB_W{1'b0}};
      pick_lo  = {TLB_W{1'b0}};
      for (k = NUM_TLBS - 1; k >= 0; k = k - 1) begin
        if (req_vec[k]) begin
          found_lo = 1'b1;
          pick_lo  = k[TLB_W-1:0];
          if (k[TLB_W-1:0] >= xbar_req_ptr_q[s]) begin
            found_hi = 1'b1;
            pick_hi  = k[TLB_W-1:0];
          end
        end
      end
      xbar_req_any[s]   = found_lo && xbar_live_q && (xbar_inq_credit_q[s] != {INQ_CNT_W{1'b0}});
      xbar_req_win[s]   = found_hi ? pick_hi : pick_lo;
      xbar_req_grant[s] = {NUM_TLBS{1'b0}};
      if (xbar_req_any[s]) xbar_req_grant[s][xbar_req_win[s]] = 1'b1;
      xbar_mreq_ready_c = xbar_mreq_ready_c | xbar_req_grant[s];
    end
  end

  // Register the slice requests
  always @(posedge clk or negedge rst_n) begin : b_req_state
    integer s;

    if (!rst_n) begin
      xbar_live_q <= 1'b0;
      xbar_sreq_valid_q <= {NUM_SLICES{1'b0}};
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        xbar_inq_credit_q[s] <= SLICE_INQ_DEPTH[INQ_CNT_W-1:0];
        xbar_req_ptr_q[s] <= {TLB_W{1'b0}};
      end
    end else begin
      xbar_live_q <= 1'b1;
      xbar_sreq_valid_q <= xbar_req_any;
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        xbar_inq_credit_q[s] <= xbar_inq_credit_q[s]
            - {{(INQ_CNT_W - 1) {1'b0}}, xbar_req_any[s]}
            + {{(INQ_CNT_W - 1) {1'b0}}, sreq_credit[s]};
        if (xbar_req_any[s]) begin
          if (xbar_req_win[s] == LAST_TLB) xbar_req_ptr_q[s] <= {TLB_W{1'b0}};
          else xbar_req_ptr_q[s] <= xbar_req_win[s] + 1'b1;
        end
      end
    end
  end

  // Request payload, qualified by its valid
  always @(posedge clk) begin : b_req_payload
    integer s;

    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      if (xbar_req_any[s]) begin
        xbar_sreq_q[s] <= {
          {(TLB_ID_W - TLB_W) {1'b0}}, xbar_req_win[s], l1_mreq[xbar_req_win[s]*MREQ_W+:MREQ_W]
        };
      end
    end
  end

  // Return candidates, queued head or bypass
  reg [NUM_SLICES-1:0] xbar_cand_valid;
  reg [NUM_SLICES-1:0] xbar_cand_bypass;
  reg [TLB_ID_W-1:0] xbar_cand_dest[0:NUM_SLICES-1];
  reg [MQ_ID_W-1:0] xbar_cand_mqid[0:NUM_SLICES-1];

  always @* begin : b_ret_cand
    integer s;

    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      xbar_cand_bypass[s] = (xbar_slot_count_q[s] == {SLOT_CNT_W{1'b0}});
      xbar_cand_valid[s]  = !xbar_cand_bypass[s] || ret_pre_valid[s];
      if (xbar_cand_bypass[s]) begin
        xbar_cand_dest[s] = ret_pre_dest[s*TLB_ID_W+:TLB_ID_W];
        xbar_cand_mqid[s] = ret_pre_mqid[s*MQ_ID_W+:MQ_ID_W];
      end else begin
        xbar_cand_dest[s] = xbar_slot_dest_q[slot_index(s, xbar_slot_head_q[s])];
        xbar_cand_mqid[s] = xbar_slot_mqid_q[slot_index(s, xbar_slot_head_q[s])];
      end
    end
  end

  // Return arbitration per TLB
  reg [NUM_TLBS-1:0] xbar_ret_any;
  reg [SLICE_W-1:0] xbar_ret_win[0:NUM_TLBS-1];
  reg [NUM_SLICES-1:0] xbar_slice_won;
  reg [NUM_SLICES-1:0] ret_vec;
  reg rfound_hi;
  reg rfound_lo;
  reg [SLICE_W-1:0] rpick_hi;
  reg [SLICE_W-1:0] rpick_lo;

  always @* begin : b_ret_arb
    integer s;
    integer t;
    integer k;

    xbar_slice_won = {NUM_SLICES{1'b0}};
    for (t = 0; t < NUM_TLBS; t = t + 1) begin
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        ret_vec[s] = xbar_cand_valid[s] && (xbar_cand_dest[s] == t[TLB_ID_W-1:0]);
      end
      rfound_hi = 1'b0;
      rfound_lo = 1'b0;
      rpick_hi  = {SLICE_W{1'b0}};
      rpick_lo  = {SLICE_W{1'b0}};
      for (k = NUM_SLICES - 1; k >= 0; k = k - 1) begin
        if (ret_vec[k]) begin
          rfound_lo = 1'b1;
          rpick_lo  = k[SLICE_W-1:0];
          if (k[SLICE_W-1:0] >= xbar_ret_ptr_q[t]) begin
            rfound_hi = 1'b1;
            rpick_hi  = k[SLICE_W-1:0];
          end
        end
      end
      xbar_ret_any[t] = rfound_lo;
      xbar_ret_win[t] = rfound_hi ? rpick_hi : rpick_lo;
      if (rfound_lo) xbar_slice_won[xbar_ret_win[t]] = 1'b1;
    end
  end

  // Record of each slice's won return, one cycle after the notice
  reg [RREC_W-1:0] xbar_won_rec[0:NUM_SLICES-1];
  reg [NUM_SLICES-1:0] xbar_won_ok;

  always @* begin : b_won_rec
    integer s;

    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      if (xbar_won_bypass_q[s]) begin
        xbar_won_rec[s] = ret_rec[s*RREC_W+:RREC_W];
        xbar_won_ok[s]  = ret_valid[s];
      end else begin
        xbar_won_rec[s] = xbar_slot_rec_q[slot_index(s, xbar_won_slot_q[s])];
        xbar_won_ok[s]  = xbar_slot_ok_q[slot_index(s, xbar_won_slot_q[s])];
      end
    end
  end

  // Advance slots, notices and fills
  always @(posedge clk or negedge rst_n) begin : b_ret_state
    integer s;
    integer t;

    if (!rst_n) begin
      xbar_slot_ok_q <= {NUM_SLICES * SLOTS{1'b0}};
      xbar_slot_held_q <= {NUM_SLICES * SLOTS{1'b0}};
      xbar_rec_due_q <= {NUM_SLICES{1'b0}};
      xbar_won_q <= {NUM_SLICES{1'b0}};
      xbar_won_bypass_q <= {NUM_SLICES{1'b0}};
      xbar_notice_valid_q <= {NUM_TLBS{1'b0}};
      xbar_fill_valid_q <= {NUM_TLBS{1'b0}};
      xbar_ret_credit_q <= {NUM_SLICES{1'b0}};
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        xbar_slot_head_q[s]  <= {SLOT_W{1'b0}};
        xbar_slot_tail_q[s]  <= {SLOT_W{1'b0}};
        xbar_slot_count_q[s] <= {SLOT_CNT_W{1'b0}};
        xbar_rec_slot_q[s]   <= {SLOT_W{1'b0}};
        xbar_won_slot_q[s]   <= {SLOT_W{1'b0}};
      end
      for (t = 0; t < NUM_TLBS; t = t + 1) begin
        xbar_ret_ptr_q[t] <= {SLICE_W{1'b0}};
        xbar_notice_slice_q[t] <= {SLICE_W{1'b0}};
      end
    end else begin
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        // Take the announced return into a slot
        if (ret_pre_valid[s]) begin
          xbar_slot_tail_q[s] <= xbar_slot_tail_q[s] + 1'b1;
        end
        xbar_slot_count_q[s] <= xbar_slot_count_q[s]
            + {{(SLOT_CNT_W - 1) {1'b0}}, ret_pre_valid[s]}
            - {{(SLOT_CNT_W - 1) {1'b0}}, xbar_slice_won[s]};
        xbar_rec_due_q[s] <= ret_pre_valid[s];
        xbar_rec_slot_q[s] <= xbar_slot_tail_q[s];

        // Capture the record one cycle after its notice
        if (xbar_rec_due_q[s]) begin
          xbar_slot_ok_q[slot_index(s, xbar_rec_slot_q[s])]   <= ret_valid[s];
          xbar_slot_held_q[slot_index(s, xbar_rec_slot_q[s])] <= ret_valid[s];
        end

        // Pop the head that won a TLB
        if (xbar_slice_won[s]) xbar_slot_head_q[s] <= xbar_slot_head_q[s] + 1'b1;
        xbar_won_q[s] <= xbar_slice_won[s];
        xbar_won_bypass_q[s] <= xbar_slice_won[s] && xbar_cand_bypass[s];
        xbar_won_slot_q[s] <= xbar_slot_head_q[s];

        // Release the slot read by the fill
        if (xbar_won_q[s]) xbar_slot_held_q[slot_index(s, xbar_won_slot_q[s])] <= 1'b0;
        xbar_ret_credit_q[s] <= xbar_won_q[s];
      end

      for (t = 0; t < NUM_TLBS; t = t + 1) begin
        xbar_notice_valid_q[t] <= xbar_ret_any[t];
        if (xbar_ret_any[t]) begin
          xbar_notice_slice_q[t] <= xbar_ret_win[t];
          if (xbar_ret_win[t] == LAST_SLICE) xbar_ret_ptr_q[t] <= {SLICE_W{1'b0}};
          else xbar_ret_ptr_q[t] <= xbar_ret_win[t] + 1'b1;
        end
        xbar_fill_valid_q[t] <= xbar_notice_valid_q[t] && xbar_won_ok[xbar_notice_slice_q[t]];
      end
    end
  end

  // Slot and fill payloads, qualified by their valid bits
  always @(posedge clk) begin : b_ret_payload
    integer s;
    integer t;

    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      if (ret_pre_valid[s]) begin
        xbar_slot_dest_q[slot_index(s, xbar_slot_tail_q[s])] <= ret_pre_dest[s*TLB_ID_W+:TLB_ID_W];
        xbar_slot_mqid_q[slot_index(s, xbar_slot_tail_q[s])] <= ret_pre_mqid[s*MQ_ID_W+:MQ_ID_W];
      end
      if (xbar_rec_due_q[s]) begin
        xbar_slot_rec_q[slot_index(s, xbar_rec_slot_q[s])] <= ret_rec[s*RREC_W+:RREC_W];
      end
    end
    for (t = 0; t < NUM_TLBS; t = t + 1) begin
      if (xbar_ret_any[t]) xbar_notice_mqid_q[t] <= xbar_cand_mqid[xbar_ret_win[t]];
      if (xbar_notice_valid_q[t]) begin
        xbar_fill_mqid_q[t] <= xbar_notice_mqid_q[t];
        xbar_fill_rec_q[t]  <= xbar_won_rec[xbar_notice_slice_q[t]];
      end
    end
  end

  // Translations older than the current epoch
  reg xbar_old_c;

  always @* begin : b_old
    integer t;
    integer k;

    xbar_old_c = 1'b0;
    for (k = 0; k < NUM_SLICES * SLOTS; k = k + 1) begin
      if (xbar_slot_held_q[k] &&
          xbar_slot_rec_q[k][RREC_STATUS_LSB+:STATUS_W] == STATUS_OK &&
          xbar_slot_rec_q[k][RREC_EPOCH_LSB+:EPOCH_W] != sdn_epoch) begin
        xbar_old_c = 1'b1;
      end
    end
    for (t = 0; t < NUM_TLBS; t = t + 1) begin
      if (xbar_fill_valid_q[t] &&
          xbar_fill_rec_q[t][RREC_STATUS_LSB+:STATUS_W] == STATUS_OK &&
          xbar_fill_rec_q[t][RREC_EPOCH_LSB+:EPOCH_W] != sdn_epoch) begin
        xbar_old_c = 1'b1;
      end
    end
  end

  // Flat copies of the counters, read by the bound assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ NUM_SLICES*INQ_CNT_W-1:0] xbar_inq_credit_flat;
  wire [NUM_SLICES*SLOT_CNT_W-1:0] xbar_slot_count_flat;
  wire [  NUM_SLICES*TLB_ID_W-1:0] xbar_cand_dest_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  // A request stays in the register for exactly the cycle in which the
  // slice takes it, so its crossed bit is that cycle's broadcast
  localparam [SREQ_W-1:0] SREQ_MARK = {{(SREQ_W - 1) {1'b0}}, 1'b1} << (SREQ_MREQ_LSB + MREQ_MARK_LSB);
  wire [SREQ_W-1:0] xbar_cross = sdn_bc_valid ? SREQ_MARK : {SREQ_W{1'b0}};

  // Outputs
  genvar g;
  generate
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_flat
      assign xbar_inq_credit_flat[g*INQ_CNT_W+:INQ_CNT_W]   = xbar_inq_credit_q[g];
      assign xbar_slot_count_flat[g*SLOT_CNT_W+:SLOT_CNT_W] = xbar_slot_count_q[g];
      assign xbar_cand_dest_flat[g*TLB_ID_W+:TLB_ID_W]      = xbar_cand_dest[g];
    end
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_slice_out
      assign sreq[g*SREQ_W+:SREQ_W] = xbar_sreq_q[g] | xbar_cross;
    end
    for (g = 0; g < NUM_TLBS; g = g + 1) begin : g_tlb_out
      assign notice_mqid[g*MQ_ID_W+:MQ_ID_W] = xbar_notice_mqid_q[g];
      assign fill_mqid[g*MQ_ID_W+:MQ_ID_W] = xbar_fill_mqid_q[g];
      assign fill_rec[g*RREC_W+:RREC_W] = xbar_fill_rec_q[g];
    end
  endgenerate

  assign l1_mreq_ready = xbar_mreq_ready_c;
  assign sreq_valid = xbar_sreq_valid_q;
  assign ret_credit = xbar_ret_credit_q;
  assign notice_valid = xbar_notice_valid_q;
  assign fill_valid = xbar_fill_valid_q;
  assign old_fill = xbar_old_c;

endmodule
