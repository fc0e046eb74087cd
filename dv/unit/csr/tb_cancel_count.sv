// CANCEL_COUNT through the register block

`timescale 1ns / 1ps

module tb_cancel_count;

  parameter NUM_CORES = 8;
  parameter NUM_SLICES = 4;
  parameter NUM_WALKERS = 8;

  `include "pst_defs.vh"

  localparam NUM_TLBS = 2 * NUM_CORES;
  localparam NC = RAS_NUM_CLASSES;
  localparam longint COUNT_MAX = 64'hFFFF_FFFF;

  // Register addresses, from the register map
  localparam [11:0] ADDR_IRQ_STATUS = 12'h020;
  localparam [11:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam [11:0] ADDR_ERRLOG_INFO = 12'h030;
  localparam [11:0] ADDR_COUNT0 = 12'h040;
  localparam [11:0] ADDR_CANCEL_COUNT = 12'h060;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #5 clk = ~clk;

  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [11:0] paddr = 12'h0;
  reg [31:0] pwdata = 32'h0;
  reg [3:0] pstrb = 4'h0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  reg walk_cancel;

  wire [NUM_CORES*CTX_W-1:0] core_ctx;
  wire [CSR_TIMEOUT_W-1:0] walk_timeout;
  wire [CSR_RETRY_W-1:0] retry_limit;
  wire [CSR_SCRUB_W-1:0] scrub_interval;
  wire scrub_en;
  wire [NC-1:0] irq_enable;
  wire [NC-1:0] irq_clear;
  wire log_clear;
  wire [NC-1:0] count_clear;
  wire cancel_clear;
  wire csr_ras_valid;
  wire [RASE_W-1:0] csr_ras_event;
  wire [NC-1:0] irq_status;
  wire log_valid;
  wire log_overflow;
  wire [RAS_CLASS_W-1:0] log_class;
  wire [RAS_SRC_W-1:0] log_src;
  wire [CORE_W-1:0] log_core;
  wire [PA_W-1:0] log_addr;
  wire [NC*RAS_CNT_W-1:0] counts;
  wire [RAS_CNT_W-1:0] cancel_count;
  wire err_irq;

  pst_csr #(
      .NUM_CORES  (NUM_CORES),
      .NUM_SLICES (NUM_SLICES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(psel),
      .apb_penable(penable),
      .apb_pwrite(pwrite),
      .apb_paddr(paddr),
      .apb_pwdata(pwdata),
      .apb_pstrb(pstrb),
      .apb_pprot(3'b001),
      .apb_prdata(prdata),
      .apb_pready(pready),
      .apb_pslverr(pslverr),
      .csr_core_ctx(core_ctx),
      .csr_walk_timeout(walk_timeout),
      .csr_retry_limit(retry_limit),
      .csr_scrub_interval(scrub_interval),
      .csr_scrub_en(scrub_en),
      .csr_irq_enable(irq_enable),
      .csr_irq_clear(irq_clear),
      .csr_log_clear(log_clear),
      .csr_count_clear(count_clear),
      .csr_cancel_clear(cancel_clear),
      .csr_ras_valid(csr_ras_valid),
      .csr_ras_event(csr_ras_event),
      .ras_irq_status(irq_status),
      .ras_log_valid(log_valid),
      .ras_log_overflow(log_overflow),
      .ras_log_class(log_class),
      .ras_log_src(log_src),
      .ras_log_core(log_core),
      .ras_log_addr(log_addr),
      .ras_counts(counts),
      .ras_cancel_count(cancel_count)
  );

  pst_ras #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) u_ras (
      .clk(clk),
      .rst_n(rst_n),
      .l1_valid({NUM_TLBS{1'b0}}),
      .l1_event({(NUM_TLBS * RASE_W) {1'b0}}),
      .l1_count({(NUM_TLBS * RAS_NUM_W) {1'b0}}),
      .slice_valid({NUM_SLICES{1'b0}}),
      .slice_event({(NUM_SLICES * RASE_W) {1'b0}}),
      .slice_count({(NUM_SLICES * RAS_NUM_W) {1'b0}}),
      .pwc_valid(1'b0),
      .pwc_event({RASE_W{1'b0}}),
      .pwc_count({RAS_NUM_W{1'b0}}),
      .walk_valid(1'b0),
      .walk_event({RASE_W{1'b0}}),
      .csr_valid(csr_ras_valid),
      .csr_event(csr_ras_event),
      .sdn_valid(1'b0),
      .sdn_event({RASE_W{1'b0}}),
      .walk_cancel(walk_cancel),
      .csr_irq_enable(irq_enable),
      .csr_irq_clear(irq_clear),
      .csr_log_clear(log_clear),
      .csr_count_clear(count_clear),
      .csr_cancel_clear(cancel_clear),
      .irq_status(irq_status),
      .log_valid(log_valid),
      .log_overflow(log_overflow),
      .log_class(log_class),
      .log_src(log_src),
      .log_core(log_core),
      .log_addr(log_addr),
      .counts(counts),
      .cancel_count(cancel_count),
      .err_irq(err_irq)
  );

  integer errors = 0;
  integer seed = 1;
  int cycle = 0;

  // Pulse history and the reference count. A read returns the saturated sum
  // of the base and of the pulses from the start cycle to two cycles before
  // its access phase. A write sets the base to zero and the start to the
  // cycle before its access phase, because the value it subtracts holds
  // exactly the pulses before that.
  longint pulse_sum[$];
  longint model_base = 0;
  int model_start = 0;
  int pulse_percent = 0;
  bit plan[int];
  int n_reads = 0;
  int n_writes = 0;
  int n_pulses = 0;
  int n_saturated_reads = 0;
  int n_irq_cycles = 0;

  task automatic fail(input string message);
    $display("ERROR @%0t cycle %0d: %s", $time, cycle, message);
    errors++;
  endtask

  function automatic longint pulses_between(input int first, input int last);
    if (last < first) return 0;
    return pulse_sum[last] - ((first > 0) ? pulse_sum[first-1] : 0);
  endfunction

  function automatic longint model_value(input int access);
    longint value;
    value = model_base + pulses_between(model_start, access - 2);
    return (value > COUNT_MAX) ? COUNT_MAX : value;
  endfunction

  // Record pulses and check every CANCEL_COUNT access
  always @(posedge clk) begin
    pulse_sum.push_back(((cycle > 0) ? pulse_sum[cycle-1] : 0) + (rst_n && walk_cancel));
    if (!rst_n) begin
      model_base  = 0;
      model_start = cycle + 1;
    end else begin
      n_pulses += walk_cancel;
      if (err_irq) n_irq_cycles++;
      if (psel && penable && pready && paddr == ADDR_CANCEL_COUNT) begin
        if (pslverr) fail("CANCEL_COUNT access with PSLVERR");
        if (!pwrite) begin
          longint expected;
          expected = model_value(cycle);
          n_reads++;
          if (prdata != expected[31:0])
            fail($sformatf("CANCEL_COUNT read %0d, expected %0d", prdata, expected));
          if (prdata == 32'hFFFF_FFFF) n_saturated_reads++;
        end else begin
          n_writes++;
          model_base  = 0;
          model_start = cycle - 1;
        end
      end
    end
    cycle++;
  end

  // Drive the walker's pulse, planned or at random
  always @(negedge clk) begin
    if (plan.exists(cycle)) walk_cancel <= plan[cycle];
    else walk_cancel <= ($urandom_range(99) < pulse_percent);
  end

  // One APB transfer with full strobes
  task automatic apb(input bit write, input [11:0] addr, input [31:0] data, output [31:0] rdata);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    rdata = prdata;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic read_cancel(output [31:0] rdata);
    apb(1'b0, ADDR_CANCEL_COUNT, 32'h0, rdata);
  endtask

  task automatic write_cancel(input [31:0] data);
    reg [31:0] rdata;
    apb(1'b1, ADDR_CANCEL_COUNT, data, rdata);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Random reads and writes under random pulses
  task automatic random_traffic(input int transfers, input int percent, input int write_percent);
    reg [31:0] rdata;
    pulse_percent = percent;
    repeat (transfers) begin
      if ($urandom_range(99) < write_percent) write_cancel($urandom);
      else read_cancel(rdata);
      if ($urandom_range(3) == 0) idle($urandom_range(4));
    end
    pulse_percent = 0;
  endtask

  // One write with a single pulse at a given offset from its access phase.
  // The write removes the five pulses before it, and the single pulse stays
  // only if it is not yet in the value that the write subtracts.
  task automatic offset_case(input int offset);
    reg [31:0] rdata;
    int start;
    longint expected;
    @(negedge clk);
    start = cycle;
    for (int k = 1; k <= 5; k++) plan[start+k] = 1'b1;
    for (int k = 6; k < 30; k++) plan[start+k] = 1'b0;
    plan[start+20+offset] = 1'b1;
    idle(8);
    read_cancel(rdata);
    if (rdata != 32'd5) fail($sformatf("five pulses read as %0d", rdata));
    idle(8);
    write_cancel(32'h0);
    idle(6);
    read_cancel(rdata);
    expected = (offset >= -1) ? 1 : 0;
    if (rdata != expected[31:0])
      fail($sformatf("pulse at offset %0d from the write: read %0d, expected %0d", offset, rdata,
                     expected));
    else
      $display("tb_cancel_count: pulse at offset %0d from the write, count %0d as expected",
               offset, rdata);
    write_cancel(32'h0);
    idle(4);
  endtask

  initial begin
    reg [31:0] rdata;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_cancel_count: seed %0d", seed);
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // Read in the first cycle after reset
    read_cancel(rdata);
    if (rdata != 0) fail("CANCEL_COUNT not zero after reset");
    apb(1'b1, ADDR_IRQ_ENABLE, {{(32 - NC) {1'b0}}, {NC{1'b1}}}, rdata);

    $display("tb_cancel_count: counting");
    random_traffic(400, 30, 0);

    $display("tb_cancel_count: writes against pulses in neighbouring cycles");
    write_cancel(32'h0);
    idle(4);
    for (int offset = -4; offset <= 4; offset++) offset_case(offset);

    $display("tb_cancel_count: random reads and writes");
    random_traffic(3000, 50, 30);
    random_traffic(1000, 100, 30);

    // Saturate from close to the top, then clear under pulses
    $display("tb_cancel_count: saturation");
    idle(4);
    @(negedge clk);
    u_ras.ras_cancel_count = 32'hFFFF_FFE0;
    model_base  = 64'hFFFF_FFE0;
    model_start = cycle;
    random_traffic(200, 60, 0);
    read_cancel(rdata);
    if (rdata != 32'hFFFF_FFFF) fail($sformatf("saturated count read as %h", rdata));
    random_traffic(200, 60, 30);

    // Reset in mid-traffic, then a read in the first cycle after it
    $display("tb_cancel_count: reset in mid-traffic");
    pulse_percent = 50;
    idle(20);
    rst_n = 1'b0;
    idle(3);
    #1 rst_n = 1'b1;
    pulse_percent = 0;
    read_cancel(rdata);
    random_traffic(300, 40, 20);

    // A cancellation is no error
    idle(4);
    apb(1'b0, ADDR_IRQ_STATUS, 32'h0, rdata);
    if (rdata != 0) fail($sformatf("IRQ_STATUS %h after cancellations", rdata));
    apb(1'b0, ADDR_ERRLOG_INFO, 32'h0, rdata);
    if (rdata != 0) fail($sformatf("ERRLOG_INFO %h after cancellations", rdata));
    for (int k = 0; k < NC; k++) begin
      apb(1'b0, 12'(ADDR_COUNT0 + 4 * k), 32'h0, rdata);
      if (rdata != 0) fail($sformatf("COUNT%0d %0d after cancellations", k, rdata));
    end
    if (n_irq_cycles != 0) fail("err_irq raised by cancellations");

    $display("tb_cancel_count: %0d pulses, %0d reads, %0d writes, %0d saturated reads", n_pulses,
             n_reads, n_writes, n_saturated_reads);
    if (n_pulses < 1000 || n_reads < 1000 || n_writes < 500 || n_saturated_reads == 0)
      fail("scenarios not all exercised");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #5000000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
