// Error collection, counters and log

module pst_ras (
    clk,
    rst_n,
    l1_valid,
    l1_event,
    l1_count,
    slice_valid,
    slice_event,
    slice_count,
    pwc_valid,
    pwc_event,
    pwc_count,
    walk_valid,
    walk_event,
    csr_valid,
    csr_event,
    sdn_valid,
    sdn_event,
    walk_cancel,
    csr_irq_enable,
    csr_irq_clear,
    csr_log_clear,
    csr_count_clear,
    csr_cancel_clear,
    irq_status,
    log_valid,
    log_overflow,
    log_class,
    log_src,
    log_core,
    log_addr,
    counts,
    cancel_count,
    err_irq
);

  parameter NUM_CORES = 8;
  parameter NUM_SLICES = 4;

  `include "pst_defs.vh"

  localparam NUM_TLBS = 2 * NUM_CORES;
  localparam NUM_SRC = NUM_TLBS + NUM_SLICES + 4;
  localparam INC_W = RAS_NUM_W + $clog2(NUM_SRC + 1);

  input clk;
  input rst_n;

  // Event sources
  input [NUM_TLBS-1:0] l1_valid;
  input [NUM_TLBS*RASE_W-1:0] l1_event;
  input [NUM_TLBS*RAS_NUM_W-1:0] l1_count;
  input [NUM_SLICES-1:0] slice_valid;
  input [NUM_SLICES*RASE_W-1:0] slice_event;
  input [NUM_SLICES*RAS_NUM_W-1:0] slice_count;
  input pwc_valid;
  input [RASE_W-1:0] pwc_event;
  input [RAS_NUM_W-1:0] pwc_count;
  input walk_valid;
  input [RASE_W-1:0] walk_event;
  input csr_valid;
  input [RASE_W-1:0] csr_event;
  input sdn_valid;
  input [RASE_W-1:0] sdn_event;
  input walk_cancel;

  // Register controls
  input [RAS_NUM_CLASSES-1:0] csr_irq_enable;
  input [RAS_NUM_CLASSES-1:0] csr_irq_clear;
  input csr_log_clear;
  input [RAS_NUM_CLASSES-1:0] csr_count_clear;
  input csr_cancel_clear;

  // Status, log and counters
  output [RAS_NUM_CLASSES-1:0] irq_status;
  output log_valid;
  output log_overflow;
  output [RAS_CLASS_W-1:0] log_class;
  output [RAS_SRC_W-1:0] log_src;
  output [CORE_W-1:0] log_core;
  output [PA_W-1:0] log_addr;
  output [RAS_NUM_CLASSES*RAS_CNT_W-1:0] counts;
  output [RAS_CNT_W-1:0] cancel_count;
  output err_irq;

  integer count_class;
  integer count_src;
  integer pick_src;
  integer sum_class;
  integer cnt_class;

  // Gather every source
  wire [NUM_SRC-1:0] ras_ev_valid = {
    sdn_valid, csr_valid, walk_valid, pwc_valid, slice_valid, l1_valid
  };
  wire [NUM_SRC*RASE_W-1:0] ras_ev_data = {
    sdn_event, csr_event, walk_event, pwc_event, slice_event, l1_event
  };

  // The walker, the register block and the shootdown unit report one error per event
  localparam [RAS_NUM_W-1:0] ONE_EVENT = {{(RAS_NUM_W - 1) {1'b0}}, 1'b1};
  wire [NUM_SRC*RAS_NUM_W-1:0] ras_ev_count = {
    ONE_EVENT, ONE_EVENT, ONE_EVENT, pwc_count, slice_count, l1_count
  };

  // Map an input position to its source code
  function automatic [RAS_SRC_W-1:0] ras_src_of;
    input integer pos;
    begin
      if (pos < NUM_TLBS) ras_src_of = RAS_SRC_L1;
      else if (pos < NUM_TLBS + NUM_SLICES) ras_src_of = RAS_SRC_L2;
      else if (pos == NUM_TLBS + NUM_SLICES) ras_src_of = RAS_SRC_PWC;
      else if (pos == NUM_TLBS + NUM_SLICES + 1) ras_src_of = RAS_SRC_WALK;
      else if (pos == NUM_TLBS + NUM_SLICES + 2) ras_src_of = RAS_SRC_CSR;
      else ras_src_of = RAS_SRC_SDN;
    end
  endfunction

  // Add the errors of each class. Every source adds its count or zero, so
  // the sum maps to one carry-save tree instead of a chain of selected
  // partial sums.
  reg [RAS_NUM_CLASSES*INC_W-1:0] ras_inc;
  reg [RAS_NUM_CLASSES-1:0] ras_class_hit;
  reg ras_src_hit;

  always @* begin
    ras_inc = {(RAS_NUM_CLASSES * INC_W) {1'b0}};
    ras_class_hit = {RAS_NUM_CLASSES{1'b0}};
    ras_src_hit = 1'b0;
    for (count_class = 0; count_class < RAS_NUM_CLASSES; count_class = count_class + 1) begin
      for (count_src = 0; count_src < NUM_SRC; count_src = count_src + 1) begin
        ras_src_hit = ras_ev_valid[count_src] &&
            ras_ev_data[count_src*RASE_W+RASE_CLASS_LSB+:RAS_CLASS_W] == count_class[RAS_CLASS_W-1:0];
        ras_inc[count_class*INC_W+:INC_W] = ras_inc[count_class*INC_W+:INC_W] +
            (ras_src_hit ? {{(INC_W - RAS_NUM_W) {1'b0}}, ras_ev_count[count_src*RAS_NUM_W+:RAS_NUM_W]} :
             {INC_W{1'b0}});
        ras_class_hit[count_class] = ras_class_hit[count_class] || ras_src_hit;
      end
    end
  end

  // Pick the event to log, lowest position first
  reg ras_any;
  reg ras_many;
  reg [RASE_W-1:0] ras_pick_event;
  reg [RAS_SRC_W-1:0] ras_pick_src;

  always @* begin
    ras_any = 1'b0;
    ras_many = 1'b0;
    ras_pick_event = {RASE_W{1'b0}};
    ras_pick_src = RAS_SRC_L1;
    for (pick_src = NUM_SRC - 1; pick_src >= 0; pick_src = pick_src - 1) begin
      if (ras_ev_valid[pick_src]) begin
        ras_many = ras_any || (ras_ev_count[pick_src*RAS_NUM_W+:RAS_NUM_W] != ONE_EVENT);
        ras_any = 1'b1;
        ras_pick_event = ras_ev_data[pick_src*RASE_W+:RASE_W];
        ras_pick_src = ras_src_of(pick_src);
      end
    end
  end

  // Register the sums ahead of the 32-bit adders, and keep the sums of the
  // previous cycle for a clear. A clear keeps the errors that are not yet in
  // the counter value it replaces, so no error is lost to it.
  reg [RAS_NUM_CLASSES*INC_W-1:0] ras_inc_s1;
  reg [RAS_NUM_CLASSES*INC_W-1:0] ras_inc_s2;
  reg [RAS_NUM_CLASSES*RAS_CNT_W-1:0] ras_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_inc_s1 <= {(RAS_NUM_CLASSES * INC_W) {1'b0}};
      ras_inc_s2 <= {(RAS_NUM_CLASSES * INC_W) {1'b0}};
    end else begin
      ras_inc_s1 <= ras_inc;
      ras_inc_s2 <= ras_inc_s1;
    end
  end

  // Add into saturating counters. A clear selects the sum of the last two
  // registered increments after the adders, so the clear pulse does not pass
  // through the 32-bit add. That sum never saturates.
  reg [RAS_NUM_CLASSES*(RAS_CNT_W+1)-1:0] ras_sum;
  reg [RAS_NUM_CLASSES*(INC_W+1)-1:0] ras_restart;

  always @* begin
    for (sum_class = 0; sum_class < RAS_NUM_CLASSES; sum_class = sum_class + 1) begin
      ras_sum[sum_class*(RAS_CNT_W+1)+:RAS_CNT_W+1] =
          {1'b0, ras_count[sum_class*RAS_CNT_W+:RAS_CNT_W]} +
          {{(RAS_CNT_W + 1 - INC_W) {1'b0}}, ras_inc_s1[sum_class*INC_W+:INC_W]};
      ras_restart[sum_class*(INC_W+1)+:INC_W+1] = {1'b0, ras_inc_s2[sum_class*INC_W+:INC_W]} +
          {1'b0, ras_inc_s1[sum_class*INC_W+:INC_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_count <= {(RAS_NUM_CLASSES * RAS_CNT_W) {1'b0}};
    end else begin
      for (cnt_class = 0; cnt_class < RAS_NUM_CLASSES; cnt_class = cnt_class + 1) begin
        if (csr_count_clear[cnt_class]) begin
          ras_count[cnt_class*RAS_CNT_W+:RAS_CNT_W] <= {
            {(RAS_CNT_W - INC_W - 1) {1'b0}}, ras_restart[cnt_class*(INC_W+1)+:INC_W+1]
          };
        end else if (ras_sum[cnt_class*(RAS_CNT_W+1)+RAS_CNT_W]) begin
          ras_count[cnt_class*RAS_CNT_W+:RAS_CNT_W] <= {RAS_CNT_W{1'b1}};
        end else begin
          ras_count[cnt_class*RAS_CNT_W+:RAS_CNT_W] <= ras_sum[cnt_class*(RAS_CNT_W+1)+:RAS_CNT_W];
        end
      end
    end
  end

  // Count cancelled walks
  // The pulse goes through the same two registers as an error increment, so
  // CANCEL_COUNT reads and clears with the timing of the COUNTn registers.
  reg ras_cancel_s1;
  reg ras_cancel_s2;
  reg [RAS_CNT_W-1:0] ras_cancel_count;
  wire ras_cancel_full = &ras_cancel_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_cancel_s1 <= 1'b0;
      ras_cancel_s2 <= 1'b0;
      ras_cancel_count <= {RAS_CNT_W{1'b0}};
    end else begin
      ras_cancel_s1 <= walk_cancel;
      ras_cancel_s2 <= ras_cancel_s1;
      if (csr_cancel_clear) begin
        ras_cancel_count <= {
          {(RAS_CNT_W - 2) {1'b0}}, ras_cancel_s2 & ras_cancel_s1, ras_cancel_s2 ^ ras_cancel_s1
        };
      end else if (ras_cancel_s1 && !ras_cancel_full) begin
        ras_cancel_count <= ras_cancel_count + 1'b1;
      end
    end
  end

  // Update interrupt status and line
  reg [RAS_NUM_CLASSES-1:0] ras_irq_status;
  reg ras_err_irq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_irq_status <= {RAS_NUM_CLASSES{1'b0}};
      ras_err_irq <= 1'b0;
    end else begin
      ras_irq_status <= (ras_irq_status & ~csr_irq_clear) | ras_class_hit;
      ras_err_irq <= |(ras_irq_status & csr_irq_enable);
    end
  end

  // Hold the first error in the log
  reg ras_log_valid;
  reg ras_log_overflow;
  reg [RAS_CLASS_W-1:0] ras_log_class;
  reg [RAS_SRC_W-1:0] ras_log_src;
  reg [CORE_W-1:0] ras_log_core;
  reg [PA_W-1:0] ras_log_addr;
  wire ras_log_held = ras_log_valid && !csr_log_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_log_valid <= 1'b0;
      ras_log_overflow <= 1'b0;
      ras_log_class <= {RAS_CLASS_W{1'b0}};
      ras_log_src <= {RAS_SRC_W{1'b0}};
      ras_log_core <= {CORE_W{1'b0}};
      ras_log_addr <= {PA_W{1'b0}};
    end else begin
      if (ras_any && !ras_log_held) begin
        ras_log_valid <= 1'b1;
        ras_log_overflow <= ras_many;
        ras_log_class <= ras_pick_event[RASE_CLASS_LSB+:RAS_CLASS_W];
        ras_log_src <= ras_pick_src;
        ras_log_core <= ras_pick_event[RASE_CORE_LSB+:CORE_W];
        ras_log_addr <= ras_pick_event[RASE_ADDR_LSB+:PA_W];
      end else if (csr_log_clear) begin
        ras_log_valid <= 1'b0;
        ras_log_overflow <= 1'b0;
      end else if (ras_any) begin
        ras_log_overflow <= 1'b1;
      end
    end
  end

  assign irq_status = ras_irq_status;
  assign err_irq = ras_err_irq;
  assign counts = ras_count;
  assign cancel_count = ras_cancel_count;
  assign log_valid = ras_log_valid;
  assign log_overflow = ras_log_overflow;
  assign log_class = ras_log_class;
  assign log_src = ras_log_src;
  assign log_core = ras_log_core;
  assign log_addr = ras_log_addr;

endmodule
