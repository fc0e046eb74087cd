// Shootdown unit checker

// The reset is both the flops' asynchronous reset and the assertions' disable.
/* verilator lint_off SYNCASYNCNET */
module pst_sdn_sva #(
    parameter NUM_CORES  = 8,
    parameter NUM_SLICES = 4,
    parameter DONE_BOUND = 48
) (
    input clk,
    input rst_n,
    input [NUM_CORES-1:0] inv_req_valid,
    input [NUM_CORES-1:0] inv_req_ready,
    input [NUM_CORES*4-1:0] inv_req_type,
    input [NUM_CORES*48-1:0] inv_req_addr,
    input [NUM_CORES*12-1:0] inv_req_tagid,
    input [NUM_CORES*16-1:0] inv_req_vmid,
    input [NUM_CORES-1:0] inv_done,
    input bc_valid,
    input [67:0] bc_desc,
    input [2:0] bc_epoch,
    input bc_first,
    input bc_last,
    input bc_single,
    input [2:0] epoch,
    input [2*NUM_CORES-1:0] l1_inv_ack,
    input [NUM_SLICES-1:0] slice_inv_ack,
    input pwc_inv_ack,
    input walk_inv_ack,
    input [2*NUM_CORES-1:0] l1_old_fill,
    input xbar_old_fill,
    input [NUM_SLICES-1:0] slice_old_fill,
    input walk_old_fill,
    input ras_valid,
    input [53:0] ras_event
);

  localparam NUM_AGENTS = 2 * NUM_CORES + NUM_SLICES + 2;
  localparam [2:0] RAS_INV_TYPE = 3'd7;

  // Take the bound from the command line when a test relaxes the agents
  integer done_bound;
  initial begin
    done_bound = DONE_BOUND;
    if ($value$plusargs("sdn_done_bound=%d", done_bound)) begin
      $display("pst_sdn_sva: completion bound %0d cycles", done_bound);
    end
  end

  wire [NUM_AGENTS-1:0] ack_all = {walk_inv_ack, pwc_inv_ack, slice_inv_ack, l1_inv_ack};
  wire old_any = (|l1_old_fill) | xbar_old_fill | (|slice_old_fill) | walk_old_fill;
  wire [NUM_CORES-1:0] accept = inv_req_valid & inv_req_ready;

  // Track commands
  reg [NUM_CORES-1:0] outstanding_q;
  reg [NUM_CORES-1:0] reserved_q;
  reg [NUM_CORES-1:0] waiting_q;
  reg [67:0] desc_q[NUM_CORES];
  reg [47:0] addr_q[NUM_CORES];
  integer age_q[NUM_CORES];

  // Track the batch in flight
  reg batch_open_q;
  reg bc_open_q;
  reg last_seen_q;
  reg [NUM_AGENTS-1:0] acked_q;
  integer batch_count_q;

  // Track coverage of each command by a broadcast and its acknowledgments
  reg [NUM_CORES-1:0] seen_q;
  reg [NUM_CORES-1:0] armed_q;
  reg [NUM_AGENTS-1:0] core_acks_q[NUM_CORES];

  // Batch window as seen in this cycle
  wire [NUM_AGENTS-1:0] acked_base = bc_first ? '0 : acked_q;
  wire last_now = bc_first ? bc_last : (last_seen_q || bc_last);
  wire [NUM_AGENTS-1:0] acked_next = acked_base | ack_all;
  wire batch_now = batch_open_q || bc_first;

  integer core;
  reg [NUM_CORES-1:0] seen_now;
  reg [NUM_CORES-1:0] arm_now;

  // Match each command against the descriptor on the broadcast
  always @* begin
    for (core = 0; core < NUM_CORES; core++) begin
      seen_now[core] = seen_q[core] || (bc_valid && (bc_desc == desc_q[core]));
      arm_now[core]  = armed_q[core] || (seen_now[core] && bc_last);
    end
  end

  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      reserved_q <= '0;
      waiting_q <= '0;
      seen_q <= '0;
      armed_q <= '0;
      batch_open_q <= 1'b0;
      bc_open_q <= 1'b0;
      last_seen_q <= 1'b0;
      acked_q <= '0;
      batch_count_q <= 0;
      for (slot = 0; slot < NUM_CORES; slot++) begin
        age_q[slot] <= 0;
        core_acks_q[slot] <= '0;
      end
    end else begin
      for (slot = 0; slot < NUM_CORES; slot++) begin
        if (accept[slot]) begin
          outstanding_q[slot] <= 1'b1;
          reserved_q[slot] <= inv_req_type[slot*4+3];
          desc_q[slot] <= {
            inv_req_vmid[slot*16+:16],
            inv_req_tagid[slot*12+:12],
            inv_req_addr[slot*48+12+:36],
            inv_req_type[slot*4+:4]
          };
          addr_q[slot] <= inv_req_addr[slot*48+:48];
          seen_q[slot] <= 1'b0;
          armed_q[slot] <= 1'b0;
          core_acks_q[slot] <= '0;
        end else if (inv_done[slot]) begin
          outstanding_q[slot] <= 1'b0;
        end else if (outstanding_q[slot]) begin
          seen_q[slot]  <= seen_now[slot];
          armed_q[slot] <= arm_now[slot];
          if (arm_now[slot]) core_acks_q[slot] <= core_acks_q[slot] | ack_all;
        end

        // Age a command from its first valid cycle
        if (inv_done[slot]) begin
          waiting_q[slot] <= inv_req_valid[slot];
          age_q[slot] <= inv_req_valid[slot] ? 1 : 0;
        end else if (waiting_q[slot] || (inv_req_valid[slot] && !outstanding_q[slot])) begin
          waiting_q[slot] <= 1'b1;
          age_q[slot] <= age_q[slot] + 1;
        end
      end

      if (batch_now) begin
        last_seen_q <= last_now;
        acked_q <= last_now ? acked_next : acked_base;
        batch_open_q <= !(last_now && (&acked_next));
        batch_count_q <= bc_first ? 1 : batch_count_q + (bc_valid ? 1 : 0);
      end
      bc_open_q <= bc_valid && !bc_last;
    end
  end

  // Handshake and completion
  genvar core_gen;
  generate
    for (core_gen = 0; core_gen < NUM_CORES; core_gen++) begin : g_core
      a_ready_low :
      assert property (@(posedge clk) disable iff (!rst_n)
          outstanding_q[core_gen] |-> !inv_req_ready[core_gen])
      else $error("pst_sdn_sva: core %0d ready while a command is outstanding", core_gen);

      a_done_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          inv_done[core_gen] |-> outstanding_q[core_gen])
      else $error("pst_sdn_sva: core %0d completion without a command", core_gen);

      a_done_bound :
      assert property (@(posedge clk) disable iff (!rst_n) age_q[core_gen] <= done_bound)
      else $error("pst_sdn_sva: core %0d command older than %0d cycles", core_gen, done_bound);

      a_done_covered :
      assert property (@(posedge clk) disable iff (!rst_n)
          inv_done[core_gen] && !reserved_q[core_gen] |->
          armed_q[core_gen] && (&core_acks_q[core_gen]))
      else
        $error("pst_sdn_sva: core %0d completed before its broadcast was acknowledged", core_gen);

      a_reserved_event :
      assert property (@(posedge clk) disable iff (!rst_n)
          inv_done[core_gen] && reserved_q[core_gen] |->
          ras_valid && ras_event[5:3] == core_gen && ras_event[53:6] == addr_q[core_gen])
      else
        $error("pst_sdn_sva: core %0d reserved type completed without its error event", core_gen);
    end
  endgenerate

  // Start gate
  a_start_no_old_fill :
  assert property (@(posedge clk) disable iff (!rst_n) bc_first |-> !$past(old_any))
  else $error("pst_sdn_sva: batch started while an old fill was held");

  a_start_after_acks :
  assert property (@(posedge clk) disable iff (!rst_n) bc_first |-> !batch_open_q)
  else $error("pst_sdn_sva: batch started before the previous acknowledgments");

  // Epoch
  a_epoch_advance :
  assert property (@(posedge clk) disable iff (!rst_n) bc_first |-> epoch == $past(epoch) + 3'd1)
  else $error("pst_sdn_sva: epoch did not advance by one at a batch");

  a_epoch_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !bc_first |-> epoch == $past(epoch))
  else $error("pst_sdn_sva: epoch changed outside a batch start");

  a_bc_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) bc_valid |-> bc_epoch == epoch)
  else $error("pst_sdn_sva: bc_epoch differs from the current epoch");

  // Broadcast framing
  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (bc_first || bc_last) |-> bc_valid)
  else $error("pst_sdn_sva: bc_first or bc_last without bc_valid");

  a_single :
  assert property (@(posedge clk) disable iff (!rst_n) bc_single == (bc_first && bc_last))
  else $error("pst_sdn_sva: bc_single does not match a batch of one");

  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) bc_open_q |-> bc_valid && !bc_first)
  else $error("pst_sdn_sva: broadcast gap inside a batch");

  a_framed :
  assert property (@(posedge clk) disable iff (!rst_n) bc_valid && !bc_open_q |-> bc_first)
  else $error("pst_sdn_sva: descriptor outside a batch");

  a_batch_size :
  assert property (@(posedge clk) disable iff (!rst_n) batch_count_q <= NUM_CORES)
  else $error("pst_sdn_sva: batch larger than the number of cores");

  a_no_reserved_bc :
  assert property (@(posedge clk) disable iff (!rst_n) bc_valid |-> !bc_desc[3])
  else $error("pst_sdn_sva: reserved type broadcast");

  a_ras_class :
  assert property (@(posedge clk) disable iff (!rst_n) ras_valid |-> ras_event[2:0] == RAS_INV_TYPE)
  else $error("pst_sdn_sva: error event of the wrong class");

  a_ras_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      ras_valid |-> inv_done[ras_event[5:3]] && reserved_q[ras_event[5:3]])
  else $error("pst_sdn_sva: error event without its reserved command");

  // Agent contract
  a_ack_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      |ack_all |-> batch_now && last_now && !(|(acked_base & ack_all)))
  else $error("pst_sdn_sva: acknowledgment outside its window or repeated");

endmodule
/* verilator lint_on SYNCASYNCNET */
