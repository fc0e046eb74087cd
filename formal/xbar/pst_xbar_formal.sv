// Crossbar proof harness

module pst_xbar_formal (
    clk,
    rst_n,
    l1_mreq_valid,
    l1_mreq_in,
    sreq_credit,
    ret_pre_valid,
    ret_pre_dest,
    ret_pre_mqid,
    ret_valid,
    ret_dest,
    ret_mqid,
    ret_rec_in,
    sdn_epoch,
    sdn_bc_valid,
    pick_a
);

  localparam NUM_CORES = 2;
  localparam NUM_SLICES = 2;
  localparam NUM_TLBS = 2 * NUM_CORES;

  `include "pst_defs.vh"

  // Fair slice: while it holds requests it frees an input-queue entry at
  // least once in CREDIT_GAP cycles
  localparam CREDIT_GAP = 3;
  localparam REQ_BOUND = NUM_TLBS * CREDIT_GAP + 1;

  // A return waits for at most one win of every other slice at its TLB, for
  // each return ahead of it in its slice
  localparam RET_BOUND = XBAR_RET_CREDITS * NUM_SLICES;

  localparam AGE_W = 5;
  localparam CNT_W = 4;

  input clk;
  input rst_n;
  input [NUM_TLBS-1:0] l1_mreq_valid;
  input [NUM_TLBS*MREQ_W-1:0] l1_mreq_in;
  input [NUM_SLICES-1:0] sreq_credit;
  input [NUM_SLICES-1:0] ret_pre_valid;
  input [NUM_SLICES*TLB_ID_W-1:0] ret_pre_dest;
  input [NUM_SLICES*MQ_ID_W-1:0] ret_pre_mqid;
  input [NUM_SLICES-1:0] ret_valid;
  input [NUM_SLICES*TLB_ID_W-1:0] ret_dest;
  input [NUM_SLICES*MQ_ID_W-1:0] ret_mqid;
  input [NUM_SLICES*RREC_W-1:0] ret_rec_in;
  input [EPOCH_W-1:0] sdn_epoch;
  input sdn_bc_valid;
  input pick_a;

  wire [NUM_TLBS-1:0] l1_mreq_ready;
  wire [NUM_TLBS*MREQ_W-1:0] l1_mreq;
  wire [NUM_SLICES*RREC_W-1:0] ret_rec;
  wire [NUM_SLICES-1:0] sreq_valid;
  wire [NUM_SLICES*SREQ_W-1:0] sreq;
  wire [NUM_SLICES-1:0] ret_credit;
  wire [NUM_TLBS-1:0] notice_valid;
  wire [NUM_TLBS*MQ_ID_W-1:0] notice_mqid;
  wire [NUM_TLBS-1:0] fill_valid;
  wire [NUM_TLBS*MQ_ID_W-1:0] fill_mqid;
  wire [NUM_TLBS*RREC_W-1:0] fill_rec;
  wire old_fill;

  pst_xbar #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .l1_mreq_valid(l1_mreq_valid),
      .l1_mreq_ready(l1_mreq_ready),
      .l1_mreq(l1_mreq),
      .sreq_valid(sreq_valid),
      .sreq(sreq),
      .sreq_credit(sreq_credit),
      .ret_pre_valid(ret_pre_valid),
      .ret_pre_dest(ret_pre_dest),
      .ret_pre_mqid(ret_pre_mqid),
      .ret_valid(ret_valid),
      .ret_dest(ret_dest),
      .ret_mqid(ret_mqid),
      .ret_rec(ret_rec),
      .ret_credit(ret_credit),
      .notice_valid(notice_valid),
      .notice_mqid(notice_mqid),
      .fill_valid(fill_valid),
      .fill_mqid(fill_mqid),
      .fill_rec(fill_rec),
      .sdn_epoch(sdn_epoch),
      .sdn_bc_valid(sdn_bc_valid),
      .old_fill(old_fill)
  );

  // Keep the whole request where its payload is checked, else only the VPN
  // bit that picks the slice, which every other bit leaves unchanged
  localparam [MREQ_W-1:0] ONE_MASK = {
    {(MREQ_W - MREQ_VPN_LSB - 1) {1'b0}}, 1'b1, {MREQ_VPN_LSB{1'b0}}
  };
`ifdef FORMAL_DELIVER
  assign l1_mreq = l1_mreq_in;
`else
  assign l1_mreq = l1_mreq_in & {NUM_TLBS{ONE_MASK}};
`endif

  // Leave free the record bits that carry a tag. The crossbar moves a record
  // as one word and reads no data bit, so the tag shows a record given to the
  // wrong return, and more bits would only add state.
  localparam TAG_W = 2 + MQ_ID_W;
  localparam [RREC_W-1:0] REC_MASK = {{(RREC_W - TAG_W) {1'b0}}, {TAG_W{1'b1}}};
  assign ret_rec = ret_rec_in & {NUM_SLICES{REC_MASK}};

  // Reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  integer t;
  integer s;

  // Slice of a VPN by the XOR fold
  function automatic [0:0] slice_of;
    input [PN_W-1:0] vpn;
    begin
      slice_of = ^vpn;
    end
  endfunction

`ifdef FORMAL_REQ
  // Hold every request until it is taken
  reg [NUM_TLBS-1:0] held_q;
  reg [NUM_TLBS*MREQ_W-1:0] held_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {NUM_TLBS{1'b0}};
    end else begin
      held_q <= l1_mreq_valid & ~l1_mreq_ready;
    end
  end

  always @(posedge clk) held_req_q <= l1_mreq;

  always @(*) begin
    for (t = 0; t < NUM_TLBS; t = t + 1) begin
      if (rst_n && held_q[t]) begin
        assume (l1_mreq_valid[t]);
        assume (l1_mreq[t*MREQ_W+:MREQ_W] == held_req_q[t*MREQ_W+:MREQ_W]);
      end
    end
  end

  // Requests expected at each slice in the next cycle
  reg [NUM_SLICES-1:0] exp_valid_q;
  reg [SREQ_W-1:0] exp_req_q[0:NUM_SLICES-1];
  reg [NUM_SLICES-1:0] taken_now;
  reg [NUM_SLICES-1:0] twice_now;
  reg [SREQ_W-1:0] taken_req[0:NUM_SLICES-1];

  always @(*) begin
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      taken_now[s] = 1'b0;
      twice_now[s] = 1'b0;
      taken_req[s] = {SREQ_W{1'b0}};
      for (t = 0; t < NUM_TLBS; t = t + 1) begin
        if (l1_mreq_valid[t] && l1_mreq_ready[t] && slice_of(
                l1_mreq[t*MREQ_W+MREQ_VPN_LSB+:PN_W]
            ) == s) begin
          twice_now[s] = twice_now[s] || taken_now[s];
          taken_now[s] = 1'b1;
          taken_req[s] = {t[TLB_ID_W-1:0], l1_mreq[t*MREQ_W+:MREQ_W]};
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) exp_valid_q <= {NUM_SLICES{1'b0}};
    else exp_valid_q <= taken_now;
  end

  always @(posedge clk) begin
    for (s = 0; s < NUM_SLICES; s = s + 1) exp_req_q[s] <= taken_req[s];
  end

  // Slice input queues, freed by the credit pulses
  reg [CNT_W-1:0] inq_used_q[0:NUM_SLICES-1];
  reg [AGE_W-1:0] inq_idle_q[0:NUM_SLICES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        inq_used_q[s] <= {CNT_W{1'b0}};
        inq_idle_q[s] <= {AGE_W{1'b0}};
      end
    end else begin
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        inq_used_q[s] <= inq_used_q[s] + sreq_valid[s] - sreq_credit[s];
        if (sreq_credit[s] || inq_used_q[s] == 0) inq_idle_q[s] <= {AGE_W{1'b0}};
        else if (inq_idle_q[s] != {AGE_W{1'b1}}) inq_idle_q[s] <= inq_idle_q[s] + 1'b1;
      end
    end
  end

  // Free only an entry that the slice holds
  always @(*) begin
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      if (rst_n) assume (!sreq_credit[s] || inq_used_q[s] != 0);
`ifdef FORMAL_FAIR
      if (rst_n && inq_used_q[s] != 0 && inq_idle_q[s] >= CREDIT_GAP - 1) assume (sreq_credit[s]);
`endif
    end
  end

  // Cycles each request has waited, and grants that passed it at its slice
  reg [AGE_W-1:0] wait_q[0:NUM_TLBS-1];
  reg [AGE_W-1:0] passed_q[0:NUM_TLBS-1];
  reg [NUM_TLBS-1:0] passed_now;
  integer u;

  always @(*) begin
    for (t = 0; t < NUM_TLBS; t = t + 1) begin
      passed_now[t] = 1'b0;
      for (u = 0; u < NUM_TLBS; u = u + 1) begin
        if (u != t && l1_mreq_valid[u] && l1_mreq_ready[u] && slice_of(
                l1_mreq[u*MREQ_W+MREQ_VPN_LSB+:PN_W]
            ) == slice_of(
                l1_mreq[t*MREQ_W+MREQ_VPN_LSB+:PN_W]
            ))
          passed_now[t] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < NUM_TLBS; t = t + 1) begin
        wait_q[t]   <= {AGE_W{1'b0}};
        passed_q[t] <= {AGE_W{1'b0}};
      end
    end else begin
      for (t = 0; t < NUM_TLBS; t = t + 1) begin
        if (!l1_mreq_valid[t] || l1_mreq_ready[t]) begin
          wait_q[t]   <= {AGE_W{1'b0}};
          passed_q[t] <= {AGE_W{1'b0}};
        end else begin
          if (wait_q[t] != {AGE_W{1'b1}}) wait_q[t] <= wait_q[t] + 1'b1;
          if (passed_now[t] && passed_q[t] != {AGE_W{1'b1}}) passed_q[t] <= passed_q[t] + 1'b1;
        end
      end
    end
  end

`ifdef FORMAL_DELIVER
  // Deliver each taken request once, to its slice, in the next cycle
  always @(posedge clk) begin
    if (rst_n && started) begin
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        assert (!twice_now[s]);
        assert (sreq_valid[s] == exp_valid_q[s]);
        // A broadcast in the register's cycle sets the mark, nothing else
        assert (!sreq_valid[s] || sreq[s*SREQ_W+:SREQ_W] ==
                (exp_req_q[s] | ({{(SREQ_W - 1) {1'b0}}, sdn_bc_valid} <<
                                 (SREQ_MREQ_LSB + MREQ_MARK_LSB))));
      end
      for (t = 0; t < NUM_TLBS; t = t + 1) assert (!l1_mreq_ready[t] || l1_mreq_valid[t]);
    end
  end
`else
  // Send only with a credit, and let each other TLB pass a waiting request
  // once
  always @(posedge clk) begin
    if (rst_n && started) begin
      for (s = 0; s < NUM_SLICES; s = s + 1) assert (inq_used_q[s] <= SLICE_INQ_DEPTH);
      for (t = 0; t < NUM_TLBS; t = t + 1) assert (passed_q[t] < NUM_TLBS);
`ifdef FORMAL_FAIR
      for (t = 0; t < NUM_TLBS; t = t + 1) assert (wait_q[t] < REQ_BOUND);
`endif
    end
  end
`endif
`endif

`ifdef FORMAL_RET
  // Return credits held by each slice
  reg [CNT_W-1:0] ret_out_q[0:NUM_SLICES-1];
  reg [NUM_SLICES-1:0] pre_q;
  reg [NUM_SLICES*TLB_ID_W-1:0] pre_dest_q;
  reg [NUM_SLICES*MQ_ID_W-1:0] pre_mqid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_q <= {NUM_SLICES{1'b0}};
      for (s = 0; s < NUM_SLICES; s = s + 1) ret_out_q[s] <= {CNT_W{1'b0}};
    end else begin
      pre_q <= ret_pre_valid;
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        ret_out_q[s] <= ret_out_q[s] + ret_pre_valid[s] - ret_credit[s];
      end
    end
  end

  always @(posedge clk) begin
    pre_dest_q <= ret_pre_dest;
    pre_mqid_q <= ret_pre_mqid;
  end

  // Announce only with a credit and to an existing TLB, and give the record
  // only in the cycle after the notice
  always @(*) begin
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      if (rst_n) begin
        assume (!ret_pre_valid[s] || ret_out_q[s] < XBAR_RET_CREDITS);
        assume (!ret_pre_valid[s] || ret_pre_dest[s*TLB_ID_W+:TLB_ID_W] < NUM_TLBS);
        assume (!ret_valid[s] || pre_q[s]);
        assume (!ret_valid[s] || ret_dest[s*TLB_ID_W+:TLB_ID_W] == pre_dest_q[s*TLB_ID_W+:TLB_ID_W]);
        assume (!ret_valid[s] || ret_mqid[s*MQ_ID_W+:MQ_ID_W] == pre_mqid_q[s*MQ_ID_W+:MQ_ID_W]);
      end
    end
  end

`ifdef FORMAL_REC
  // Tag every record with the TLB and ID of its notice
  always @(*) begin
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      if (rst_n && ret_valid[s]) begin
        assume (ret_rec[s*RREC_W+:TAG_W] == {pre_dest_q[s*TLB_ID_W+:2], pre_mqid_q[s*MQ_ID_W+:MQ_ID_W]});
      end
    end
  end
`endif

  // Tag every return with its slice in bit 0 of the miss-queue ID, so that
  // each notice names the slice it came from. The crossbar only carries the
  // ID, so the tag restricts no other behaviour.
  always @(*) begin
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      if (rst_n) assume (!ret_pre_valid[s] || ret_pre_mqid[s*MQ_ID_W] == s);
    end
  end

  // Notices of each slice in this cycle
  reg [NUM_SLICES-1:0] from_slice;
  reg [NUM_SLICES-1:0] from_twice;
  reg [TLB_ID_W-1:0] from_dest[0:NUM_SLICES-1];
  reg [MQ_ID_W-1:0] from_mqid[0:NUM_SLICES-1];

  always @(*) begin
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      from_slice[s] = 1'b0;
      from_twice[s] = 1'b0;
      from_dest[s]  = {TLB_ID_W{1'b0}};
      from_mqid[s]  = {MQ_ID_W{1'b0}};
      for (t = 0; t < NUM_TLBS; t = t + 1) begin
        if (notice_valid[t] && notice_mqid[t*MQ_ID_W] == s) begin
          from_twice[s] = from_twice[s] || from_slice[s];
          from_slice[s] = 1'b1;
          from_dest[s]  = t[TLB_ID_W-1:0];
          from_mqid[s]  = notice_mqid[t*MQ_ID_W+:MQ_ID_W];
        end
      end
    end
  end

  // Returns of each slice waiting for their notice
  reg [CNT_W-1:0] pend_q[0:NUM_SLICES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < NUM_SLICES; s = s + 1) pend_q[s] <= {CNT_W{1'b0}};
    end else begin
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        pend_q[s] <= pend_q[s] + ret_pre_valid[s] - from_slice[s];
      end
    end
  end

  // Tracked return A of one slice
  (* anyconst *) reg [0:0] tr_slice;
  (* anyconst *) reg [TLB_ID_W-1:0] a_dest;
  (* anyconst *) reg [MQ_ID_W-1:0] a_mqid;

  always @(*) assume (a_dest < NUM_TLBS && a_mqid[0] == tr_slice);

  reg a_live_q;
  reg a_done_q;
  reg [CNT_W-1:0] a_ahead_q;
  reg [AGE_W-1:0] a_age_q;
  reg a_rec_due_q;
  reg a_fill_due_q;
  reg a_ok_q;

  wire take_a = pick_a && !a_live_q && !a_done_q && ret_pre_valid[tr_slice] &&
      ret_pre_dest[tr_slice*TLB_ID_W+:TLB_ID_W] == a_dest &&
      ret_pre_mqid[tr_slice*MQ_ID_W+:MQ_ID_W] == a_mqid;
  wire tr_note = from_slice[tr_slice];
  wire a_noticed = a_live_q && tr_note && a_ahead_q == 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_live_q <= 1'b0;
      a_done_q <= 1'b0;
      a_ahead_q <= {CNT_W{1'b0}};
      a_age_q <= {AGE_W{1'b0}};
      a_rec_due_q <= 1'b0;
      a_fill_due_q <= 1'b0;
      a_ok_q <= 1'b0;
    end else begin
      a_rec_due_q  <= take_a;
      a_fill_due_q <= a_noticed;
      if (a_rec_due_q) a_ok_q <= ret_valid[tr_slice];

      if (take_a) begin
        a_live_q  <= 1'b1;
        a_ahead_q <= pend_q[tr_slice] - tr_note;
        a_age_q   <= {AGE_W{1'b0}};
      end else if (a_live_q) begin
        if (a_noticed) begin
          a_live_q <= 1'b0;
          a_done_q <= 1'b1;
        end else if (tr_note) begin
          a_ahead_q <= a_ahead_q - 1'b1;
        end
        if (a_age_q != {AGE_W{1'b1}}) a_age_q <= a_age_q + 1'b1;
      end
    end
  end

  // Fills follow their notices
  reg [NUM_TLBS-1:0] notice_q;
  reg [NUM_TLBS*MQ_ID_W-1:0] notice_mqid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) notice_q <= {NUM_TLBS{1'b0}};
    else notice_q <= notice_valid;
  end

  always @(posedge clk) notice_mqid_q <= notice_mqid;

  always @(posedge clk) begin
    if (rst_n && started) begin
`ifndef FORMAL_REC
      // Notice only a waiting return, at most one per slice and cycle
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        assert (!from_twice[s]);
        assert (!from_slice[s] || pend_q[s] != 0);
        assert (pend_q[s] <= XBAR_RET_CREDITS);
        assert (!ret_credit[s] || ret_out_q[s] != 0);
        assert (ret_out_q[s] <= XBAR_RET_CREDITS);
      end

      // Give the returns of one slice in the order they were announced
      assert (!a_noticed || (from_dest[tr_slice] == a_dest && from_mqid[tr_slice] == a_mqid));

      // Give the record of A with its fill, or no fill if A was cancelled
      assert (!a_fill_due_q || fill_valid[a_dest] == a_ok_q);
      assert (!(a_fill_due_q && a_ok_q) || fill_mqid[a_dest*MQ_ID_W+:MQ_ID_W] == a_mqid);
      for (t = 0; t < NUM_TLBS; t = t + 1) begin
        assert (!fill_valid[t] || notice_q[t]);
        assert (!fill_valid[t] || fill_mqid[t*MQ_ID_W+:MQ_ID_W] == notice_mqid_q[t*MQ_ID_W+:MQ_ID_W]);
      end

      // Notice A within its bound
      assert (!a_live_q || a_age_q < RET_BOUND);
`else
      // Give each fill the record that the slice gave for its TLB and ID
      for (t = 0; t < NUM_TLBS; t = t + 1) begin
        assert (!fill_valid[t] ||
                fill_rec[t*RREC_W+:TAG_W] == {t[1:0], fill_mqid[t*MQ_ID_W+:MQ_ID_W]});
      end
`endif
    end
  end

`ifdef FORMAL_COVER
  always @(posedge clk) begin
    if (rst_n && started) begin
      cover (a_noticed && a_ahead_q == 0 && a_age_q > 4);
      cover (a_fill_due_q && !a_ok_q);
    end
  end
`endif
`endif

endmodule
