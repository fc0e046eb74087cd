// L2 slice shootdown agent

module pst_l2_inv (
    clk,
    rst_n,
    sdn_bc_valid,
    sdn_bc_desc,
    sdn_bc_epoch,
    sdn_bc_first,
    sdn_bc_last,
    sdn_bc_single,
    probe_valid,
    probe_desc,
    probe_issue,
    probe_done,
    filter_active,
    filter_desc,
    flush_all,
    sweep_pending,
    sweep_reserve,
    sweep_set,
    sweep_mask,
    sweep_issue,
    sweep_done,
    sweep_done_mask,
    cur_epoch,
    eff_epoch,
    last_single,
    last_desc,
    inv_ack,
    csr_scrub_en,
    csr_scrub_interval
);

  parameter NUM_SETS = 128;
  parameter NUM_FILTERS = 4;
  parameter PROBE_DEPTH = 8;
  parameter RETIRE_DELAY = 3;

  `include "pst_defs.vh"

  localparam SET_W = $clog2(NUM_SETS);
  localparam SWEEP_CNT_W = $clog2(NUM_SETS + 1);
  localparam PQ_W = $clog2(PROBE_DEPTH);
  localparam PQ_CNT_W = $clog2(PROBE_DEPTH + 1);
  localparam DRAIN_W = $clog2(RETIRE_DELAY + 1);
  localparam [SWEEP_CNT_W-1:0] SWEEP_ALL = NUM_SETS[SWEEP_CNT_W-1:0];

  // Filter states
  localparam FST_W = 2;
  localparam [FST_W-1:0] FST_FREE = 2'd0;
  localparam [FST_W-1:0] FST_SWEEP = 2'd1;
  localparam [FST_W-1:0] FST_DRAIN = 2'd2;

  input clk;
  input rst_n;

  input sdn_bc_valid;
  input [INVD_W-1:0] sdn_bc_desc;
  input [EPOCH_W-1:0] sdn_bc_epoch;
  input sdn_bc_first;
  input sdn_bc_last;
  input sdn_bc_single;

  output probe_valid;
  output [INVD_W-1:0] probe_desc;
  input probe_issue;
  input probe_done;

  output [NUM_FILTERS-1:0] filter_active;
  output [NUM_FILTERS*INVD_W-1:0] filter_desc;
  output flush_all;

  output sweep_pending;
  output sweep_reserve;
  output [SET_W-1:0] sweep_set;
  output [NUM_FILTERS-1:0] sweep_mask;
  input sweep_issue;
  input sweep_done;
  input [NUM_FILTERS-1:0] sweep_done_mask;

  output [EPOCH_W-1:0] cur_epoch;
  output [EPOCH_W-1:0] eff_epoch;
  output last_single;
  output [INVD_W-1:0] last_desc;
  output inv_ack;

  input csr_scrub_en;
  input [CSR_SCRUB_W-1:0] csr_scrub_interval;

  reg [INVD_W-1:0] inv_pq_desc_q[0:PROBE_DEPTH-1];
  reg [PQ_W-1:0] inv_pq_head_q;
  reg [PQ_W-1:0] inv_pq_tail_q;
  reg [PQ_CNT_W-1:0] inv_pq_count_q;
  reg [PQ_CNT_W-1:0] inv_probe_busy_q;

  reg [FST_W-1:0] inv_fst_q[0:NUM_FILTERS-1];
  reg [INVD_W-1:0] inv_fdesc_q[0:NUM_FILTERS-1];
  reg [SWEEP_CNT_W-1:0] inv_issued_q[0:NUM_FILTERS-1];
  reg [SWEEP_CNT_W-1:0] inv_swept_q[0:NUM_FILTERS-1];
  reg [DRAIN_W-1:0] inv_drain_q[0:NUM_FILTERS-1];

  reg [SET_W-1:0] inv_sweep_set_q;
  reg [2:0] inv_slot_q;
  reg [CSR_SCRUB_W-1:0] inv_scrub_cnt_q;
  reg inv_scrub_pend_q;

  reg [EPOCH_W-1:0] inv_cur_epoch_q;
  reg [EPOCH_W-1:0] inv_eff_epoch_q;
  reg inv_last_single_q;
  reg [INVD_W-1:0] inv_last_desc_q;
  reg inv_batch_open_q;
  reg inv_batch_last_q;
  reg inv_ack_q;


  // Classify the broadcast descriptor
  wire [INV_TYPE_W-1:0] inv_bc_type = sdn_bc_desc[INVD_TYPE_LSB+:INV_TYPE_W];
  wire inv_bc_by_va = (inv_bc_type == INV_GUEST_VA) || (inv_bc_type == INV_HOST_VA);
  wire inv_bc_bulk = !inv_bc_by_va && !inv_bc_type[INV_TYPE_W-1];
  wire inv_bc_probe = sdn_bc_valid && inv_bc_by_va;
  wire inv_bc_filter = sdn_bc_valid && inv_bc_bulk;

  // Find a free filter
  reg inv_free_any;
  reg [$clog2(NUM_FILTERS)-1:0] inv_free_idx;

  always @* begin : b_free
    integer f;

    inv_free_any = 1'b0;
    inv_free_idx = {$clog2(NUM_FILTERS) {1'b0}};
    for (f = NUM_FILTERS - 1; f >= 0; f = f - 1) begin
      if (inv_fst_q[f] == FST_FREE) begin
        inv_free_any = 1'b1;
        inv_free_idx = f[$clog2(NUM_FILTERS)-1:0];
      end
    end
  end

  wire inv_install = inv_bc_filter && inv_free_any;
  wire inv_flush = inv_bc_filter && !inv_free_any;

  // Filters still owed a sweep pass
  reg [NUM_FILTERS-1:0] inv_owed;
  reg [NUM_FILTERS-1:0] inv_active;

  always @* begin : b_owed
    integer f;

    for (f = 0; f < NUM_FILTERS; f = f + 1) begin
      inv_owed[f]   = (inv_fst_q[f] == FST_SWEEP) && (inv_issued_q[f] != SWEEP_ALL);
      inv_active[f] = (inv_fst_q[f] != FST_FREE);
    end
  end

  wire inv_sweep_pending = (|inv_owed) || inv_scrub_pend_q;

  // Probe queue
  always @(posedge clk or negedge rst_n) begin : b_probe_ctrl
    if (!rst_n) begin
      inv_pq_head_q <= {PQ_W{1'b0}};
      inv_pq_tail_q <= {PQ_W{1'b0}};
      inv_pq_count_q <= {PQ_CNT_W{1'b0}};
      inv_probe_busy_q <= {PQ_CNT_W{1'b0}};
    end else begin
      if (inv_bc_probe) inv_pq_tail_q <= inv_pq_tail_q + 1'b1;
      if (probe_issue) inv_pq_head_q <= inv_pq_head_q + 1'b1;
      inv_pq_count_q <= inv_pq_count_q + {{(PQ_CNT_W - 1) {1'b0}}, inv_bc_probe}
          - {{(PQ_CNT_W - 1) {1'b0}}, probe_issue};
      inv_probe_busy_q <= inv_probe_busy_q + {{(PQ_CNT_W - 1) {1'b0}}, probe_issue}
          - {{(PQ_CNT_W - 1) {1'b0}}, probe_done};
    end
  end

  always @(posedge clk) begin : b_probe_payload
    if (inv_bc_probe) inv_pq_desc_q[inv_pq_tail_q] <= sdn_bc_desc;
  end

  // Filters, sweep progress and retirement
  always @(posedge clk or negedge rst_n) begin : b_filter_ctrl
    integer f;

    if (!rst_n) begin
      for (f = 0; f < NUM_FILTERS; f = f + 1) begin
        inv_fst_q[f] <= FST_FREE;
        inv_issued_q[f] <= {SWEEP_CNT_W{1'b0}};
        inv_swept_q[f] <= {SWEEP_CNT_W{1'b0}};
        inv_drain_q[f] <= {DRAIN_W{1'b0}};
      end
    end else begin
      for (f = 0; f < NUM_FILTERS; f = f + 1) begin
        case (inv_fst_q[f])
          FST_SWEEP: begin
            if (sweep_issue && inv_owed[f]) inv_issued_q[f] <= inv_issued_q[f] + 1'b1;
            if (sweep_done && sweep_done_mask[f]) inv_swept_q[f] <= inv_swept_q[f] + 1'b1;
            // Hold the filter a few cycles after the last clear, because a
            // lookup that read its set just before the clear is still ahead
            // of its compare stage
            if (inv_flush || (inv_swept_q[f] == SWEEP_ALL)) begin
              inv_fst_q[f]   <= FST_DRAIN;
              inv_drain_q[f] <= RETIRE_DELAY[DRAIN_W-1:0];
            end
          end
          FST_DRAIN: begin
            if (inv_drain_q[f] == {DRAIN_W{1'b0}}) inv_fst_q[f] <= FST_FREE;
            else inv_drain_q[f] <= inv_drain_q[f] - 1'b1;
          end
          default: begin
            if (inv_install && inv_free_idx == f[$clog2(NUM_FILTERS)-1:0]) begin
              inv_fst_q[f] <= FST_SWEEP;
              inv_issued_q[f] <= {SWEEP_CNT_W{1'b0}};
              inv_swept_q[f] <= {SWEEP_CNT_W{1'b0}};
            end
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin : b_filter_payload
    integer f;

    for (f = 0; f < NUM_FILTERS; f = f + 1) begin
      if (inv_install && inv_free_idx == f[$clog2(NUM_FILTERS)-1:0]) inv_fdesc_q[f] <= sdn_bc_desc;
    end
  end

  // Sweep pointer, reserved slot and scrub timer
  always @(posedge clk or negedge rst_n) begin : b_sweep
    if (!rst_n) begin
      inv_sweep_set_q <= {SET_W{1'b0}};
      inv_slot_q <= 3'd0;
      inv_scrub_cnt_q <= {CSR_SCRUB_W{1'b0}};
      inv_scrub_pend_q <= 1'b0;
    end else begin
      // Reserve the next slot whenever a sweep starts, so that each filter
      // gets its 128 sets within 1,024 cycles of its install
      if (inv_install || !inv_sweep_pending) inv_slot_q <= 3'd7;
      else inv_slot_q <= inv_slot_q + 1'b1;
      if (sweep_issue) inv_sweep_set_q <= inv_sweep_set_q + 1'b1;
      if (!csr_scrub_en) begin
        inv_scrub_cnt_q  <= {CSR_SCRUB_W{1'b0}};
        inv_scrub_pend_q <= 1'b0;
      end else begin
        if (inv_scrub_cnt_q + 1'b1 >= csr_scrub_interval) inv_scrub_cnt_q <= {CSR_SCRUB_W{1'b0}};
        else inv_scrub_cnt_q <= inv_scrub_cnt_q + 1'b1;
        if (inv_scrub_cnt_q + 1'b1 >= csr_scrub_interval) inv_scrub_pend_q <= 1'b1;
        else if (sweep_issue) inv_scrub_pend_q <= 1'b0;
      end
    end
  end

  // Epochs and acknowledgment
  wire inv_probes_idle = (inv_pq_count_q == {PQ_CNT_W{1'b0}}) &&
      (inv_probe_busy_q == {PQ_CNT_W{1'b0}});
  wire inv_batch_done = inv_batch_open_q && inv_batch_last_q && inv_probes_idle && !sdn_bc_valid;

  always @(posedge clk or negedge rst_n) begin : b_epoch
    if (!rst_n) begin
      inv_cur_epoch_q <= {EPOCH_W{1'b0}};
      inv_eff_epoch_q <= {EPOCH_W{1'b0}};
      inv_last_single_q <= 1'b0;
      inv_last_desc_q <= {INVD_W{1'b0}};
      inv_batch_open_q <= 1'b0;
      inv_batch_last_q <= 1'b0;
      inv_ack_q <= 1'b0;
    end else begin
      inv_ack_q <= inv_batch_done;
      if (sdn_bc_valid && sdn_bc_first) begin
        inv_cur_epoch_q   <= sdn_bc_epoch;
        inv_last_single_q <= sdn_bc_single;
        inv_last_desc_q   <= sdn_bc_desc;
        inv_batch_open_q  <= 1'b1;
        inv_batch_last_q  <= sdn_bc_last;
      end else begin
        if (sdn_bc_valid && sdn_bc_last) inv_batch_last_q <= 1'b1;
        if (inv_batch_done) begin
          inv_batch_open_q <= 1'b0;
          inv_batch_last_q <= 1'b0;
          inv_eff_epoch_q  <= inv_cur_epoch_q;
        end
      end
    end
  end

  // Outputs
  genvar g;
  generate
    for (g = 0; g < NUM_FILTERS; g = g + 1) begin : g_filter_out
      assign filter_desc[g*INVD_W+:INVD_W] = inv_fdesc_q[g];
    end
  endgenerate

  assign probe_valid = (inv_pq_count_q != {PQ_CNT_W{1'b0}});
  assign probe_desc = inv_pq_desc_q[inv_pq_head_q];
  assign filter_active = inv_active;
  assign flush_all = inv_flush;
  assign sweep_pending = inv_sweep_pending;
  assign sweep_reserve = inv_sweep_pending && (inv_slot_q == 3'd7);
  assign sweep_set = inv_sweep_set_q;
  assign sweep_mask = inv_owed;
  assign cur_epoch = inv_cur_epoch_q;
  assign eff_epoch = inv_eff_epoch_q;
  assign last_single = inv_last_single_q;
  assign last_desc = inv_last_desc_q;
  assign inv_ack = inv_ack_q;

endmodule
