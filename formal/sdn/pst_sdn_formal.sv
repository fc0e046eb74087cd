// Shootdown unit proof harness

module pst_sdn_formal (
    clk,
    rst_n,
    inv_req_valid,
    inv_req_type,
    inv_req_addr,
    inv_req_tagid,
    inv_req_vmid,
    ack,
    old_fill
);

  localparam NUM_CORES = 2;
  localparam NUM_SLICES = 2;
  localparam NUM_TLBS = 2 * NUM_CORES;
  localparam NUM_AGENTS = NUM_TLBS + NUM_SLICES + 2;
  localparam NUM_OLD = NUM_TLBS + NUM_SLICES + 2;

  // Agent limits assumed by the completion bound
  localparam ACK_MAX = 4;
  localparam OLD_WINDOW = 6;
  localparam DONE_BOUND = 17;
  localparam AGE_W = 6;

  input clk;
  input rst_n;
  input [NUM_CORES-1:0] inv_req_valid;
  input [NUM_CORES*4-1:0] inv_req_type;
  input [NUM_CORES*48-1:0] inv_req_addr;
  input [NUM_CORES*12-1:0] inv_req_tagid;
  input [NUM_CORES*16-1:0] inv_req_vmid;
  input [NUM_AGENTS-1:0] ack;
  input [NUM_OLD-1:0] old_fill;

  wire [NUM_CORES-1:0] inv_req_ready;
  wire [NUM_CORES-1:0] inv_done;
  wire bc_valid;
  wire [67:0] bc_desc;
  wire [2:0] bc_epoch;
  wire bc_first;
  wire bc_last;
  wire bc_single;
  wire [2:0] epoch;
  wire ras_valid;
  wire [53:0] ras_event;

  pst_sdn #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .inv_req_valid(inv_req_valid),
      .inv_req_ready(inv_req_ready),
      .inv_req_type(inv_req_type),
      .inv_req_addr(inv_req_addr),
      .inv_req_tagid(inv_req_tagid),
      .inv_req_vmid(inv_req_vmid),
      .inv_done(inv_done),
      .bc_valid(bc_valid),
      .bc_desc(bc_desc),
      .bc_epoch(bc_epoch),
      .bc_first(bc_first),
      .bc_last(bc_last),
      .bc_single(bc_single),
      .epoch(epoch),
      .l1_inv_ack(ack[NUM_TLBS-1:0]),
      .slice_inv_ack(ack[NUM_TLBS+:NUM_SLICES]),
      .pwc_inv_ack(ack[NUM_TLBS+NUM_SLICES]),
      .walk_inv_ack(ack[NUM_TLBS+NUM_SLICES+1]),
      .l1_old_fill(old_fill[NUM_TLBS-1:0]),
      .xbar_old_fill(old_fill[NUM_TLBS]),
      .slice_old_fill(old_fill[NUM_TLBS+1+:NUM_SLICES]),
      .walk_old_fill(old_fill[NUM_TLBS+1+NUM_SLICES]),
      .ras_valid(ras_valid),
      .ras_event(ras_event)
  );

  // Reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  wire old_any = |old_fill;
  wire [NUM_CORES-1:0] accept = inv_req_valid & inv_req_ready;

  // Batch window
  reg batch_open_q;
  reg last_seen_q;
  reg bc_open_q;
  reg [NUM_AGENTS-1:0] acked_q;
  reg [AGE_W-1:0] since_last_q;
  reg [AGE_W-1:0] since_epoch_q;
  reg [2:0] epoch_q;
  reg old_any_q;

  wire [NUM_AGENTS-1:0] acked_base = bc_first ? {NUM_AGENTS{1'b0}} : acked_q;
  wire last_now = bc_first ? bc_last : (last_seen_q || bc_last);
  wire [NUM_AGENTS-1:0] acked_next = acked_base | ack;
  wire batch_now = batch_open_q || bc_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_open_q <= 1'b0;
      last_seen_q <= 1'b0;
      bc_open_q <= 1'b0;
      acked_q <= {NUM_AGENTS{1'b0}};
      since_last_q <= {AGE_W{1'b0}};
      since_epoch_q <= {AGE_W{1'b1}};
      epoch_q <= 3'd0;
      old_any_q <= 1'b0;
    end else begin
      if (batch_now) begin
        last_seen_q <= last_now;
        acked_q <= last_now ? acked_next : acked_base;
        batch_open_q <= !(last_now && (&acked_next));
      end
      if (bc_last) since_last_q <= 1;
      else if (since_last_q != {AGE_W{1'b1}}) since_last_q <= since_last_q + 1'b1;
      if (bc_first) since_epoch_q <= 1;
      else if (since_epoch_q != {AGE_W{1'b1}}) since_epoch_q <= since_epoch_q + 1'b1;
      bc_open_q <= bc_valid && !bc_last;
      epoch_q   <= epoch;
      old_any_q <= old_any;
    end
  end

  // Agents acknowledge once per batch, from the cycle of bc_last on
  always @(*) begin
    if (rst_n) assume ((ack & ~({NUM_AGENTS{batch_now && last_now}} & ~acked_base)) == 0);
  end

`ifdef FORMAL_BOUND
  // Agents answer within ACK_MAX cycles and drain old fills within OLD_WINDOW
  always @(*) begin
    if (rst_n && batch_open_q && last_seen_q && !bc_first && since_last_q >= ACK_MAX) begin
      assume ((ack | acked_q) == {NUM_AGENTS{1'b1}});
    end
    if (rst_n && since_epoch_q > OLD_WINDOW) assume (!old_any);
  end
`endif

  // Command tracking
  reg [NUM_CORES-1:0] outstanding_q;
  reg [NUM_CORES-1:0] reserved_q;
  reg [NUM_CORES-1:0] seen_q;
  reg [NUM_CORES-1:0] armed_q;
  reg [67:0] desc_q[0:NUM_CORES-1];
  reg [47:0] addr_q[0:NUM_CORES-1];
  reg [NUM_AGENTS-1:0] core_acks_q[0:NUM_CORES-1];
  reg [AGE_W-1:0] age_q[0:NUM_CORES-1];

  genvar core_gen;
  generate
    for (core_gen = 0; core_gen < NUM_CORES; core_gen = core_gen + 1) begin : g_core
      wire match = bc_valid && (bc_desc == desc_q[core_gen]);
      wire seen_now = seen_q[core_gen] || match;
      wire arm_now = armed_q[core_gen] || (seen_now && bc_last);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          outstanding_q[core_gen] <= 1'b0;
          reserved_q[core_gen] <= 1'b0;
          seen_q[core_gen] <= 1'b0;
          armed_q[core_gen] <= 1'b0;
          core_acks_q[core_gen] <= {NUM_AGENTS{1'b0}};
          age_q[core_gen] <= {AGE_W{1'b0}};
          desc_q[core_gen] <= 68'd0;
          addr_q[core_gen] <= 48'd0;
        end else if (accept[core_gen]) begin
          outstanding_q[core_gen] <= 1'b1;
          reserved_q[core_gen] <= inv_req_type[core_gen*4+3];
          desc_q[core_gen] <= {
            inv_req_vmid[core_gen*16+:16],
            inv_req_tagid[core_gen*12+:12],
            inv_req_addr[core_gen*48+12+:36],
            inv_req_type[core_gen*4+:4]
          };
          addr_q[core_gen] <= inv_req_addr[core_gen*48+:48];
          seen_q[core_gen] <= 1'b0;
          armed_q[core_gen] <= 1'b0;
          core_acks_q[core_gen] <= {NUM_AGENTS{1'b0}};
          age_q[core_gen] <= 1;
        end else if (inv_done[core_gen]) begin
          outstanding_q[core_gen] <= 1'b0;
          age_q[core_gen] <= {AGE_W{1'b0}};
        end else if (outstanding_q[core_gen]) begin
          seen_q[core_gen]  <= seen_now;
          armed_q[core_gen] <= arm_now;
          if (arm_now) core_acks_q[core_gen] <= core_acks_q[core_gen] | ack;
          if (age_q[core_gen] != {AGE_W{1'b1}}) age_q[core_gen] <= age_q[core_gen] + 1'b1;
        end
      end

      // Exactly one completion per accepted command
      always @(posedge clk) begin
        if (rst_n) begin
          assert (!inv_done[core_gen] || outstanding_q[core_gen]);
          assert (!(outstanding_q[core_gen] && inv_req_ready[core_gen]));
          assert (!(inv_done[core_gen] && !reserved_q[core_gen]) ||
                  (armed_q[core_gen] && (&core_acks_q[core_gen])));
          assert (!(inv_done[core_gen] && reserved_q[core_gen]) ||
                  (ras_valid && ras_event[5:3] == core_gen && ras_event[53:6] == addr_q[core_gen]));
`ifdef FORMAL_BOUND
          assert (age_q[core_gen] <= DONE_BOUND);
`endif
        end
      end
    end
  endgenerate

  // Gate, epoch and framing
  always @(posedge clk) begin
    if (rst_n && started) begin
      assert (!bc_first || !old_any_q);
      assert (!bc_first || !batch_open_q);
      assert (!bc_first || epoch == epoch_q + 3'd1);
      assert (bc_first || epoch == epoch_q);
      assert (!bc_valid || bc_epoch == epoch);
      assert (bc_single == (bc_first && bc_last));
      assert (!(bc_first || bc_last) || bc_valid);
      assert (!bc_open_q || (bc_valid && !bc_first));
      assert (!(bc_valid && !bc_open_q) || bc_first);
      assert (!bc_valid || !bc_desc[3]);
      assert (!ras_valid || ras_event[2:0] == 3'd7);
    end
  end

`ifdef FORMAL_COVER
  // Delay the old-fill flag by three cycles
  reg old_any_q2;
  reg old_any_q3;
  always @(posedge clk) begin
    old_any_q2 <= old_any_q;
    old_any_q3 <= old_any_q2;
  end

  // Reach the interesting cases
  always @(posedge clk) begin
    if (rst_n && started) begin
      cover (inv_done == 2'b11 && !ras_valid);
      cover (bc_valid && bc_last && !bc_first);
      cover (ras_valid && inv_done == 2'b11);
      cover (bc_first && epoch == 3'd3);
      cover (bc_first && old_any_q3);
    end
  end
`endif

endmodule
