// Penstemon-TLB shootdown unit

module pst_sdn (
    clk,
    rst_n,
    inv_req_valid,
    inv_req_ready,
    inv_req_type,
    inv_req_addr,
    inv_req_tagid,
    inv_req_vmid,
    inv_done,
    bc_valid,
    bc_desc,
    bc_epoch,
    bc_first,
    bc_last,
    bc_single,
    epoch,
    l1_inv_ack,
    slice_inv_ack,
    pwc_inv_ack,
    walk_inv_ack,
    l1_old_fill,
    xbar_old_fill,
    slice_old_fill,
    walk_old_fill,
    ras_valid,
    ras_event
);

  parameter NUM_CORES = 8;
  parameter NUM_SLICES = 4;

  `include "pst_defs.vh"

  localparam NUM_TLBS = 2 * NUM_CORES;
  localparam NUM_AGENTS = NUM_TLBS + NUM_SLICES + 2;

  localparam SDN_ST_W = 2;
  localparam [SDN_ST_W-1:0] SDN_IDLE = 2'd0;
  localparam [SDN_ST_W-1:0] SDN_BCAST = 2'd1;
  localparam [SDN_ST_W-1:0] SDN_COLLECT = 2'd2;
  localparam [SDN_ST_W-1:0] SDN_DONE = 2'd3;

  input clk;
  input rst_n;
  input [NUM_CORES-1:0] inv_req_valid;
  output [NUM_CORES-1:0] inv_req_ready;
  input [NUM_CORES*INV_TYPE_W-1:0] inv_req_type;
  input [NUM_CORES*VA_W-1:0] inv_req_addr;
  input [NUM_CORES*TAGID_W-1:0] inv_req_tagid;
  input [NUM_CORES*VMID_W-1:0] inv_req_vmid;
  output [NUM_CORES-1:0] inv_done;
  output bc_valid;
  output [INVD_W-1:0] bc_desc;
  output [EPOCH_W-1:0] bc_epoch;
  output bc_first;
  output bc_last;
  output bc_single;
  output [EPOCH_W-1:0] epoch;
  input [NUM_TLBS-1:0] l1_inv_ack;
  input [NUM_SLICES-1:0] slice_inv_ack;
  input pwc_inv_ack;
  input walk_inv_ack;
  input [NUM_TLBS-1:0] l1_old_fill;
  input xbar_old_fill;
  input [NUM_SLICES-1:0] slice_old_fill;
  input walk_old_fill;
  output ras_valid;
  output [RASE_W-1:0] ras_event;

  // Command slots
  reg [NUM_CORES-1:0] sdn_ready_q;
  reg [NUM_CORES-1:0] sdn_slot_valid_q;
  reg [NUM_CORES-1:0] sdn_slot_reserved_q;
  reg [NUM_CORES-1:0] sdn_slot_batch_q;
  reg [NUM_CORES*INV_TYPE_W-1:0] sdn_slot_type_q;
  reg [NUM_CORES*VA_W-1:0] sdn_slot_addr_q;
  reg [NUM_CORES*TAGID_W-1:0] sdn_slot_tagid_q;
  reg [NUM_CORES*VMID_W-1:0] sdn_slot_vmid_q;

  // Batch control
  reg [SDN_ST_W-1:0] sdn_state_q;
  reg [SDN_ST_W-1:0] sdn_state_d;
  reg [NUM_CORES-1:0] sdn_remain_q;
  reg [EPOCH_W-1:0] sdn_epoch_q;
  reg [NUM_AGENTS-1:0] sdn_ack_q;
  reg [NUM_AGENTS-1:0] sdn_seen_q;
  reg sdn_old_fill_q;

  // Broadcast and completion outputs
  reg sdn_bc_valid_q;
  reg [INVD_W-1:0] sdn_bc_desc_q;
  reg sdn_bc_first_q;
  reg sdn_bc_last_q;
  reg sdn_bc_single_q;
  reg [NUM_CORES-1:0] sdn_done_q;
  reg sdn_ras_valid_q;
  reg [RASE_W-1:0] sdn_ras_event_q;

  wire [NUM_CORES-1:0] sdn_accept_s0;
  wire [NUM_AGENTS-1:0] sdn_ack_all;
  wire sdn_old_fill_s0;
  wire [NUM_CORES-1:0] sdn_wait_s1;
  wire [NUM_CORES-1:0] sdn_reserved_s1;
  wire sdn_start_s1;
  wire [NUM_CORES-1:0] sdn_source_s1;
  wire [NUM_CORES-1:0] sdn_rest_s1;
  wire sdn_last_s1;
  wire sdn_send_s1;
  wire sdn_all_acked_s1;
  wire sdn_finish_s1;
  wire [NUM_CORES-1:0] sdn_release_s1;

  reg [NUM_CORES-1:0] sdn_pick_s1;
  reg [INVD_W-1:0] sdn_pick_desc_s1;
  reg [NUM_CORES-1:0] sdn_reserved_pick_s1;
  reg [CORE_W-1:0] sdn_reserved_pick_core_s1;
  reg [VA_W-1:0] sdn_reserved_pick_addr_s1;

  integer pick_core;
  integer reserved_core;
  integer flag_core;
  integer load_core;

  // Gather acknowledgments and old-fill flags
  assign sdn_ack_all = {walk_inv_ack, pwc_inv_ack, slice_inv_ack, l1_inv_ack};
  assign sdn_old_fill_s0 = (|l1_old_fill) | xbar_old_fill | (|slice_old_fill) | walk_old_fill;

  // Accept commands
  assign sdn_accept_s0 = inv_req_valid & sdn_ready_q;

  // Classify waiting commands
  assign sdn_wait_s1 = sdn_slot_valid_q & ~sdn_slot_reserved_q & ~sdn_slot_batch_q;
  assign sdn_reserved_s1 = sdn_slot_valid_q & sdn_slot_reserved_q;

  // Start a batch
  // The old-fill OR is checked live and one cycle late, because the walker
  // may raise it in the cycle after it takes the new epoch.
  assign sdn_start_s1 = ((sdn_state_q == SDN_IDLE) || (sdn_state_q == SDN_DONE)) &&
      (|sdn_wait_s1) && !sdn_old_fill_s0 && !sdn_old_fill_q;

  // Pick the next descriptor
  assign sdn_source_s1 = sdn_start_s1 ? sdn_wait_s1 : sdn_remain_q;
  assign sdn_rest_s1 = sdn_source_s1 & ~sdn_pick_s1;
  assign sdn_last_s1 = (sdn_rest_s1 == {NUM_CORES{1'b0}});
  assign sdn_send_s1 = sdn_start_s1 || (sdn_state_q == SDN_BCAST);

  always @* begin
    sdn_pick_s1 = {NUM_CORES{1'b0}};
    sdn_pick_desc_s1 = {INVD_W{1'b0}};
    for (pick_core = NUM_CORES - 1; pick_core >= 0; pick_core = pick_core - 1) begin
      if (sdn_source_s1[pick_core]) begin
        sdn_pick_s1 = {NUM_CORES{1'b0}};
        sdn_pick_s1[pick_core] = 1'b1;
        sdn_pick_desc_s1 = {
          sdn_slot_vmid_q[pick_core*VMID_W+:VMID_W],
          sdn_slot_tagid_q[pick_core*TAGID_W+:TAGID_W],
          sdn_slot_addr_q[pick_core*VA_W+PAGE_SHIFT+:PN_W],
          sdn_slot_type_q[pick_core*INV_TYPE_W+:INV_TYPE_W]
        };
      end
    end
  end

  // Collect acknowledgments
  // An acknowledgment counts only from the cycle of bc_last on. An agent that
  // answers early stalls the batch rather than completing it unsafely.
  assign sdn_all_acked_s1 = &(sdn_seen_q | sdn_ack_q);
  assign sdn_finish_s1 = (sdn_state_q == SDN_COLLECT) && !sdn_bc_last_q && sdn_all_acked_s1;

  // Pick one reserved command
  always @* begin
    sdn_reserved_pick_s1 = {NUM_CORES{1'b0}};
    sdn_reserved_pick_core_s1 = {CORE_W{1'b0}};
    sdn_reserved_pick_addr_s1 = {VA_W{1'b0}};
    for (reserved_core = NUM_CORES - 1; reserved_core >= 0; reserved_core = reserved_core - 1) begin
      if (sdn_reserved_s1[reserved_core]) begin
        sdn_reserved_pick_s1 = {NUM_CORES{1'b0}};
        sdn_reserved_pick_s1[reserved_core] = 1'b1;
        sdn_reserved_pick_core_s1 = reserved_core[CORE_W-1:0];
        sdn_reserved_pick_addr_s1 = sdn_slot_addr_q[reserved_core*VA_W+:VA_W];
      end
    end
  end

  // Complete the batch and the reserved command
  assign sdn_release_s1 = (sdn_finish_s1 ? sdn_slot_batch_q : {NUM_CORES{1'b0}}) | sdn_reserved_pick_s1;

  // Next batch state
  always @* begin
    sdn_state_d = sdn_state_q;
    case (sdn_state_q)
      SDN_IDLE, SDN_DONE: begin
        if (sdn_start_s1) sdn_state_d = sdn_last_s1 ? SDN_COLLECT : SDN_BCAST;
        else sdn_state_d = SDN_IDLE;
      end
      SDN_BCAST: begin
        if (sdn_last_s1) sdn_state_d = SDN_COLLECT;
      end
      default: begin
        if (sdn_finish_s1) sdn_state_d = SDN_DONE;
      end
    endcase
  end

  // Slot control
  // Ready stays low through the inv_done cycle and rises one cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sdn_ready_q <= {NUM_CORES{1'b0}};
      sdn_slot_valid_q <= {NUM_CORES{1'b0}};
      sdn_slot_reserved_q <= {NUM_CORES{1'b0}};
      sdn_slot_batch_q <= {NUM_CORES{1'b0}};
    end else begin
      sdn_slot_valid_q <= (sdn_slot_valid_q & ~sdn_release_s1) | sdn_accept_s0;
      sdn_ready_q <= ~(sdn_slot_valid_q | sdn_accept_s0);
      sdn_slot_batch_q <= (sdn_slot_batch_q & ~sdn_release_s1) |
          (sdn_start_s1 ? sdn_wait_s1 : {NUM_CORES{1'b0}});
      for (flag_core = 0; flag_core < NUM_CORES; flag_core = flag_core + 1) begin
        if (sdn_accept_s0[flag_core])
          sdn_slot_reserved_q[flag_core] <= inv_req_type[flag_core*INV_TYPE_W+INV_TYPE_W-1];
      end
    end
  end

  // Slot payload
  always @(posedge clk) begin
    for (load_core = 0; load_core < NUM_CORES; load_core = load_core + 1) begin
      if (sdn_accept_s0[load_core]) begin
        sdn_slot_type_q[load_core*INV_TYPE_W+:INV_TYPE_W] <= inv_req_type[load_core*INV_TYPE_W+:INV_TYPE_W];
        sdn_slot_addr_q[load_core*VA_W+:VA_W] <= inv_req_addr[load_core*VA_W+:VA_W];
        sdn_slot_tagid_q[load_core*TAGID_W+:TAGID_W] <= inv_req_tagid[load_core*TAGID_W+:TAGID_W];
        sdn_slot_vmid_q[load_core*VMID_W+:VMID_W] <= inv_req_vmid[load_core*VMID_W+:VMID_W];
      end
    end
  end

  // Batch control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sdn_state_q <= SDN_IDLE;
      sdn_remain_q <= {NUM_CORES{1'b0}};
      sdn_epoch_q <= {EPOCH_W{1'b0}};
      sdn_ack_q <= {NUM_AGENTS{1'b0}};
      sdn_seen_q <= {NUM_AGENTS{1'b0}};
      sdn_old_fill_q <= 1'b0;
    end else begin
      sdn_state_q <= sdn_state_d;
      sdn_ack_q <= sdn_ack_all;
      sdn_old_fill_q <= sdn_old_fill_s0;
      if (sdn_send_s1) sdn_remain_q <= sdn_rest_s1;
      if (sdn_start_s1) sdn_epoch_q <= sdn_epoch_q + 1'b1;
      if (sdn_start_s1) sdn_seen_q <= {NUM_AGENTS{1'b0}};
      else if ((sdn_state_q == SDN_COLLECT) && !sdn_bc_last_q) sdn_seen_q <= sdn_seen_q | sdn_ack_q;
    end
  end

  // Broadcast registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sdn_bc_valid_q  <= 1'b0;
      sdn_bc_desc_q   <= {INVD_W{1'b0}};
      sdn_bc_first_q  <= 1'b0;
      sdn_bc_last_q   <= 1'b0;
      sdn_bc_single_q <= 1'b0;
    end else begin
      sdn_bc_valid_q  <= sdn_send_s1;
      sdn_bc_first_q  <= sdn_start_s1;
      sdn_bc_last_q   <= sdn_send_s1 && sdn_last_s1;
      sdn_bc_single_q <= sdn_start_s1 && sdn_last_s1;
      if (sdn_send_s1) sdn_bc_desc_q <= sdn_pick_desc_s1;
    end
  end

  // Completions and error events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sdn_done_q <= {NUM_CORES{1'b0}};
      sdn_ras_valid_q <= 1'b0;
      sdn_ras_event_q <= {RASE_W{1'b0}};
    end else begin
      sdn_done_q <= sdn_release_s1;
      sdn_ras_valid_q <= |sdn_reserved_s1;
      if (|sdn_reserved_s1) begin
        sdn_ras_event_q <= {sdn_reserved_pick_addr_s1, sdn_reserved_pick_core_s1, RAS_INV_TYPE};
      end
    end
  end

  assign inv_req_ready = sdn_ready_q;
  assign inv_done = sdn_done_q;
  assign bc_valid = sdn_bc_valid_q;
  assign bc_desc = sdn_bc_desc_q;
  assign bc_epoch = sdn_epoch_q;
  assign bc_first = sdn_bc_first_q;
  assign bc_last = sdn_bc_last_q;
  assign bc_single = sdn_bc_single_q;
  assign epoch = sdn_epoch_q;
  assign ras_valid = sdn_ras_valid_q;
  assign ras_event = sdn_ras_event_q;

endmodule
