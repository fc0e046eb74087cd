// Error collection testbench

module tb_ras;

  `include "pst_defs.vh"

  parameter int NUM_CORES = 8;
  parameter int NUM_SLICES = 4;
  localparam int NUM_TLBS = 2 * NUM_CORES;
  localparam int NUM_SRC = NUM_TLBS + NUM_SLICES + 4;
  localparam int NC = RAS_NUM_CLASSES;
  localparam longint CNT_MAX = 64'hFFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;
  initial #1 rst_n = 1'b0;

  // Inputs, one valid and event per source position
  logic [NUM_SRC-1:0] ev_valid;
  logic [RASE_W-1:0] ev_data[NUM_SRC];
  logic [NUM_TLBS*RASE_W-1:0] l1_event;
  logic [NUM_SLICES*RASE_W-1:0] slice_event;
  logic [RAS_NUM_W-1:0] ev_count[NUM_SRC];
  logic [NUM_TLBS*RAS_NUM_W-1:0] l1_count;
  logic [NUM_SLICES*RAS_NUM_W-1:0] slice_count;
  logic [NC-1:0] irq_enable;
  logic [NC-1:0] irq_clear;
  logic log_clear;
  logic [NC-1:0] count_clear;
  logic walk_cancel;
  logic cancel_clear;

  // Outputs
  logic [NC-1:0] irq_status;
  logic log_valid;
  logic log_overflow;
  logic [RAS_CLASS_W-1:0] log_class;
  logic [RAS_SRC_W-1:0] log_src;
  logic [CORE_W-1:0] log_core;
  logic [PA_W-1:0] log_addr;
  logic [NC*RAS_CNT_W-1:0] counts;
  logic [RAS_CNT_W-1:0] cancel_count;
  logic err_irq;

  always_comb begin
    for (int i = 0; i < NUM_TLBS; i++) l1_event[i*RASE_W+:RASE_W] = ev_data[i];
    for (int i = 0; i < NUM_SLICES; i++) slice_event[i*RASE_W+:RASE_W] = ev_data[NUM_TLBS+i];
    for (int i = 0; i < NUM_TLBS; i++) l1_count[i*RAS_NUM_W+:RAS_NUM_W] = ev_count[i];
    for (int i = 0; i < NUM_SLICES; i++) slice_count[i*RAS_NUM_W+:RAS_NUM_W] = ev_count[NUM_TLBS+i];
  end

  pst_ras #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .l1_valid(ev_valid[NUM_TLBS-1:0]),
      .l1_event(l1_event),
      .l1_count(l1_count),
      .slice_valid(ev_valid[NUM_TLBS+:NUM_SLICES]),
      .slice_event(slice_event),
      .slice_count(slice_count),
      .pwc_valid(ev_valid[NUM_TLBS+NUM_SLICES]),
      .pwc_event(ev_data[NUM_TLBS+NUM_SLICES]),
      .pwc_count(ev_count[NUM_TLBS+NUM_SLICES]),
      .walk_valid(ev_valid[NUM_TLBS+NUM_SLICES+1]),
      .walk_event(ev_data[NUM_TLBS+NUM_SLICES+1]),
      .csr_valid(ev_valid[NUM_TLBS+NUM_SLICES+2]),
      .csr_event(ev_data[NUM_TLBS+NUM_SLICES+2]),
      .sdn_valid(ev_valid[NUM_TLBS+NUM_SLICES+3]),
      .sdn_event(ev_data[NUM_TLBS+NUM_SLICES+3]),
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

  function automatic logic [RAS_SRC_W-1:0] src_of(int pos);
    if (pos < NUM_TLBS) return RAS_SRC_L1;
    if (pos < NUM_TLBS + NUM_SLICES) return RAS_SRC_L2;
    case (pos - NUM_TLBS - NUM_SLICES)
      0: return RAS_SRC_PWC;
      1: return RAS_SRC_WALK;
      2: return RAS_SRC_CSR;
      default: return RAS_SRC_SDN;
    endcase
  endfunction

  int unsigned seed = 1;
  int unsigned run_cycles = 20000;
  longint cycle;
  int unsigned density = 5;

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $finish;
  endtask

  // Reference state. A counter shows the errors of two cycles back and
  // earlier, and a clear pulse keeps the errors of the two cycles before it.
  longint m_count[NC];
  int m_inc_pipe[NC];
  int m_inc_pipe2[NC];
  longint m_cancel;
  bit m_cancel_pipe;
  bit m_cancel_pipe2;
  bit directed;
  logic [NC-1:0] m_status;
  bit m_irq;
  bit m_log_valid;
  bit m_log_overflow;
  logic [RASE_W-1:0] m_log_cands[$];
  logic [RAS_SRC_W-1:0] m_log_srcs[$];
  bit m_log_fresh;
  logic [RASE_W-1:0] m_log_event;
  logic [RAS_SRC_W-1:0] m_log_src;

  int unsigned n_events, n_saturated, n_overflow, n_logs, n_irq;
  int unsigned n_cancels, n_cancel_clears, n_cancel_saturated;

  task automatic reset_models();
    for (int k = 0; k < NC; k++) begin
      m_count[k] = 0;
      m_inc_pipe[k] = 0;
      m_inc_pipe2[k] = 0;
    end
    m_cancel = 0;
    m_cancel_pipe = 0;
    m_cancel_pipe2 = 0;
    m_status = '0;
    m_irq = 0;
    m_log_valid = 0;
    m_log_overflow = 0;
    m_log_fresh = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (err_irq || log_valid || irq_status != 0 || counts != 0 || cancel_count != 0)
        fail("outputs not cleared in reset");
      reset_models();
      ev_valid <= '0;
      for (int s = 0; s < NUM_SRC; s++) ev_count[s] <= 8'd1;
      irq_clear <= '0;
      log_clear <= 0;
      count_clear <= '0;
      walk_cancel <= 1'b0;
      cancel_clear <= 1'b0;
    end else begin
      int inc_now[NC];
      int n_now;
      cycle++;

      // Check outputs against the reference
      for (int k = 0; k < NC; k++) begin
        if (counts[k*RAS_CNT_W+:RAS_CNT_W] != m_count[k][31:0])
          fail($sformatf(
               "class %0d count %0d, expected %0d", k, counts[k*RAS_CNT_W+:RAS_CNT_W], m_count[k]));
      end
      if (cancel_count != m_cancel[31:0])
        fail($sformatf("cancel count %0d, expected %0d", cancel_count, m_cancel));
      if (irq_status != m_status)
        fail($sformatf("irq status %h, expected %h", irq_status, m_status));
      if (err_irq != m_irq) fail("interrupt line");
      if (log_valid != m_log_valid || log_overflow != m_log_overflow)
        fail($sformatf(
             "log valid %0d overflow %0d, expected %0d %0d",
             log_valid,
             log_overflow,
             m_log_valid,
             m_log_overflow
             ));
      if (m_log_valid && m_log_fresh) begin
        bit ok;
        ok = 0;
        foreach (m_log_cands[i]) begin
          if (log_class == m_log_cands[i][RASE_CLASS_LSB+:RAS_CLASS_W] &&
              log_core == m_log_cands[i][RASE_CORE_LSB+:CORE_W] &&
              log_addr == m_log_cands[i][RASE_ADDR_LSB+:PA_W] && log_src == m_log_srcs[i])
            ok = 1;
        end
        if (!ok) fail("logged event is none of the first cycle's events");
        m_log_event = {log_addr, log_core, log_class};
        m_log_src   = log_src;
        m_log_fresh = 0;
        n_logs++;
      end else if (m_log_valid) begin
        if ({log_addr, log_core, log_class} != m_log_event || log_src != m_log_src)
          fail("log changed while held");
      end
      if (err_irq) n_irq++;

      // Advance the reference by this cycle's inputs
      n_now = 0;
      for (int k = 0; k < NC; k++) inc_now[k] = 0;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (ev_valid[s]) begin
          inc_now[ev_data[s][RASE_CLASS_LSB+:RAS_CLASS_W]] += int'(ev_count[s]);
          n_now += int'(ev_count[s]);
        end
      end
      n_events += n_now;
      m_irq = |(m_status & irq_enable);
      m_status = (m_status & ~irq_clear);
      for (int k = 0; k < NC; k++) if (inc_now[k] > 0) m_status[k] = 1'b1;
      for (int k = 0; k < NC; k++) begin
        if (count_clear[k]) m_count[k] = m_inc_pipe2[k];
        m_count[k] += m_inc_pipe[k];
        if (m_count[k] > CNT_MAX) begin
          m_count[k] = CNT_MAX;
          n_saturated++;
        end
        m_inc_pipe2[k] = m_inc_pipe[k];
        m_inc_pipe[k]  = inc_now[k];
      end
      if (cancel_clear) begin
        m_cancel = m_cancel_pipe2;
        n_cancel_clears++;
      end
      m_cancel += m_cancel_pipe;
      if (m_cancel > CNT_MAX) begin
        m_cancel = CNT_MAX;
        n_cancel_saturated++;
      end
      m_cancel_pipe2 = m_cancel_pipe;
      m_cancel_pipe  = walk_cancel;
      n_cancels += walk_cancel;
      if (n_now > 0 && (!m_log_valid || log_clear)) begin
        m_log_valid = 1;
        m_log_overflow = (n_now > 1);
        m_log_fresh = 1;
        m_log_cands.delete();
        m_log_srcs.delete();
        for (int s = 0; s < NUM_SRC; s++) begin
          if (ev_valid[s]) begin
            m_log_cands.push_back(ev_data[s]);
            m_log_srcs.push_back(src_of(s));
          end
        end
      end else if (log_clear) begin
        m_log_valid = 0;
        m_log_overflow = 0;
      end else if (n_now > 0) begin
        if (!m_log_overflow) n_overflow++;
        m_log_overflow = 1;
      end

      // Drive the next cycle
      if (!directed) begin
        for (int s = 0; s < NUM_SRC; s++) begin
        logic [RASE_W-1:0] e;
        e[RASE_CLASS_LSB+:RAS_CLASS_W] = 3'($urandom_range(NC - 1));
        e[RASE_CORE_LSB+:CORE_W] = 3'($urandom_range(NUM_CORES - 1));
        e[RASE_ADDR_LSB+:PA_W] = {$urandom(), 16'($urandom())};
          ev_data[s]  <= e;
          ev_valid[s] <= ($urandom_range(999) < density);
          ev_count[s] <= (s < NUM_TLBS + NUM_SLICES + 1 && $urandom_range(3) == 0) ?
              8'($urandom_range(255, 1)) : 8'd1;
        end
        irq_clear   <= ($urandom_range(99) < 10) ? NC'($urandom()) : '0;
        log_clear   <= ($urandom_range(99) < 3);
        count_clear <= ($urandom_range(99) < 2) ? NC'(1 << $urandom_range(NC - 1)) : '0;
        walk_cancel <= ($urandom_range(999) < 3 * density);
        cancel_clear <= ($urandom_range(99) < 2);
        if ($urandom_range(99) < 2) irq_enable <= NC'($urandom());
      end
    end
  end

  // Drive one cycle of a directed burst
  task automatic burst_cycle(input int l1_errors, input int slice_errors, input int pwc_errors,
                             input bit walk_event, input bit clear);
    @(negedge clk);
    ev_valid = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      ev_data[s] = '0;
      ev_data[s][RASE_CLASS_LSB+:RAS_CLASS_W] = (s == NUM_TLBS + NUM_SLICES + 1) ? RAS_TIMEOUT :
          (s < NUM_TLBS) ? RAS_L1_PARITY : (s < NUM_TLBS + NUM_SLICES) ? RAS_L2_PARITY :
          RAS_PWC_PARITY;
      ev_count[s] = 8'd1;
    end
    if (l1_errors > 0) begin
      ev_valid[0] = 1'b1;
      ev_count[0] = 8'(l1_errors);
    end
    if (l1_errors > 255) begin
      ev_count[0] = 8'd255;
      ev_valid[NUM_TLBS-1] = 1'b1;
      ev_count[NUM_TLBS-1] = 8'(l1_errors - 255);
    end
    if (slice_errors > 0) begin
      ev_valid[NUM_TLBS] = 1'b1;
      ev_count[NUM_TLBS] = 8'(slice_errors);
    end
    if (pwc_errors > 0) begin
      ev_valid[NUM_TLBS+NUM_SLICES] = 1'b1;
      ev_count[NUM_TLBS+NUM_SLICES] = 8'(pwc_errors);
    end
    ev_valid[NUM_TLBS+NUM_SLICES+1] = walk_event;
    irq_clear = '0;
    log_clear = 1'b0;
    count_clear = clear ? NC'(1 << RAS_L1_PARITY) : '0;
    walk_cancel = 1'b0;
    cancel_clear = 1'b0;
  endtask

  // Compare one counter with a value worked out by hand
  task automatic expect_count(input int k, input longint value, input string what);
    repeat (3) @(posedge clk);
    if (counts[k*RAS_CNT_W+:RAS_CNT_W] != value[31:0])
      fail($sformatf("%s: class %0d count %0d, expected %0d", what, k,
                     counts[k*RAS_CNT_W+:RAS_CNT_W], value));
    $display("tb_ras: %s, class %0d count %0d as expected", what, k, value);
  endtask

  // Directed bursts with several errors in a cycle and a clear in mid-burst
  task automatic directed_bursts();
    directed = 1;
    @(negedge clk);
    ev_valid = '0;
    walk_cancel = 1'b0;
    cancel_clear = 1'b0;
    count_clear = {NC{1'b1}};
    @(negedge clk);
    count_clear = '0;
    expect_count(RAS_L1_PARITY, 0, "cleared before the bursts");

    // Errors of four cycles, 3 + 2 + 7 + 300 L1 errors
    burst_cycle(3, 4, 2, 1, 0);
    burst_cycle(2, 0, 0, 1, 0);
    burst_cycle(7, 5, 3, 0, 0);
    burst_cycle(300, 0, 0, 0, 0);
    burst_cycle(0, 0, 0, 0, 0);
    expect_count(RAS_L1_PARITY, 312, "four-cycle burst");
    expect_count(RAS_L2_PARITY, 9, "four-cycle burst");
    expect_count(RAS_PWC_PARITY, 5, "four-cycle burst");
    expect_count(RAS_TIMEOUT, 2, "four-cycle burst");

    // Clear pulse in the fourth cycle of a burst of 10, 20, 30, 40, 50 and 60,
    // so the errors of the first cycle are the only ones removed
    burst_cycle(10, 0, 0, 0, 0);
    burst_cycle(20, 0, 0, 0, 0);
    burst_cycle(30, 0, 0, 0, 0);
    burst_cycle(40, 0, 0, 0, 1);
    burst_cycle(50, 0, 0, 0, 0);
    burst_cycle(60, 0, 0, 0, 0);
    burst_cycle(0, 0, 0, 0, 0);
    expect_count(RAS_L1_PARITY, 200, "clear in mid-burst");

    // Clear pulse in the cycle after the last errors, which all stay
    burst_cycle(0, 0, 0, 0, 1);
    burst_cycle(0, 0, 0, 0, 0);
    burst_cycle(0, 0, 0, 0, 0);
    burst_cycle(0, 0, 0, 0, 0);
    burst_cycle(5, 0, 0, 0, 0);
    burst_cycle(6, 0, 0, 0, 1);
    burst_cycle(0, 0, 0, 0, 0);
    expect_count(RAS_L1_PARITY, 11, "clear just after a burst");
    @(negedge clk);
    directed = 0;
  endtask

  // Drive one cycle of cancel pulses with no error event
  task automatic cancel_cycle(input bit pulse, input bit clear);
    @(negedge clk);
    ev_valid = '0;
    irq_clear = '0;
    log_clear = 1'b0;
    count_clear = '0;
    walk_cancel = pulse;
    cancel_clear = clear;
  endtask

  task automatic expect_cancel(input longint value, input string what);
    repeat (3) @(posedge clk);
    if (cancel_count != value[31:0])
      fail($sformatf("%s: cancel count %0d, expected %0d", what, cancel_count, value));
    $display("tb_ras: %s, cancel count %0d as expected", what, value);
  endtask

  // Cancel counts worked out by hand. A clear pulse subtracts the value that
  // the counter showed in the cycle before it, which holds the pulses of three
  // and more cycles before the clear.
  task automatic directed_cancels();
    directed = 1;
    @(negedge clk);
    ev_valid = '0;
    irq_enable = {NC{1'b1}};
    irq_clear = {NC{1'b1}};
    log_clear = 1'b1;
    count_clear = {NC{1'b1}};
    walk_cancel = 1'b0;
    cancel_clear = 1'b1;
    @(negedge clk);
    irq_clear = '0;
    log_clear = 1'b0;
    count_clear = '0;
    cancel_clear = 1'b0;
    expect_cancel(0, "cleared before the cancels");

    // Six pulses in nine cycles
    cancel_cycle(1, 0);
    cancel_cycle(0, 0);
    cancel_cycle(1, 0);
    cancel_cycle(1, 0);
    cancel_cycle(0, 0);
    cancel_cycle(1, 0);
    cancel_cycle(1, 0);
    cancel_cycle(0, 0);
    cancel_cycle(1, 0);
    cancel_cycle(0, 0);
    expect_cancel(6, "six pulses");

    // A cancellation is no error
    repeat (40) cancel_cycle(1, 0);
    cancel_cycle(0, 0);
    repeat (3) @(posedge clk);
    if (irq_status != 0 || err_irq || log_valid || log_overflow || counts != 0)
      fail("a cancel pulse set an interrupt, log or error count");
    expect_cancel(46, "forty more pulses, no interrupt or log");

    // Clear in the fourth cycle of seven pulses, which removes the 46 and the first pulse
    cancel_cycle(1, 0);
    cancel_cycle(1, 0);
    cancel_cycle(1, 0);
    cancel_cycle(1, 1);
    cancel_cycle(1, 0);
    cancel_cycle(1, 0);
    cancel_cycle(1, 0);
    cancel_cycle(0, 0);
    expect_cancel(6, "clear in mid-burst");

    // Pulses in the two cycles before the clear and in its own cycle all stay
    cancel_cycle(1, 0);
    cancel_cycle(1, 0);
    cancel_cycle(1, 1);
    cancel_cycle(0, 0);
    expect_cancel(3, "clear against pulses in the same and previous cycles");

    // Pulse in the cycle after the clear
    cancel_cycle(0, 1);
    cancel_cycle(1, 0);
    cancel_cycle(0, 0);
    expect_cancel(1, "clear before a pulse");

    // Saturate from three below the top
    @(negedge clk);
    u_dut.ras_cancel_count = 32'hFFFF_FFFC;
    m_cancel = 64'hFFFF_FFFC;
    repeat (6) cancel_cycle(1, 0);
    cancel_cycle(0, 0);
    expect_cancel(CNT_MAX, "saturated");
    cancel_cycle(1, 0);
    cancel_cycle(0, 0);
    expect_cancel(CNT_MAX, "held at the top");

    // A clear of the saturated count keeps the pulses not yet shown
    cancel_cycle(1, 0);
    cancel_cycle(1, 1);
    cancel_cycle(0, 0);
    expect_cancel(2, "clear of a saturated count");
    if (irq_status != 0 || err_irq || log_valid || counts != 0)
      fail("a cancel pulse set an interrupt, log or error count");
    @(negedge clk);
    irq_enable = '0;
    walk_cancel = 1'b0;
    directed = 0;
  endtask

  // Sequence
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($urandom(seed));
    $display("tb_ras: seed %0d, %0d cycles", seed, run_cycles);
    ev_valid   = '0;
    irq_enable = '0;
    directed   = 0;
    walk_cancel = 1'b0;
    cancel_clear = 1'b0;
    for (int s = 0; s < NUM_SRC; s++) ev_count[s] = 8'd1;
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Bursts with counts worked out by hand
    $display("tb_ras: directed bursts");
    directed_bursts();
    $display("tb_ras: directed cancels");
    directed_cancels();

    // Sparse events
    $display("tb_ras: sparse events");
    density = 5;
    while (cycle < run_cycles / 4) @(posedge clk);

    // Every source at once
    $display("tb_ras: dense events");
    density = 600;
    while (cycle < run_cycles / 2) @(posedge clk);

    // Counters close to the top, so they saturate
    $display("tb_ras: saturation");
    @(negedge clk);
    for (int k = 0; k < NC; k++) begin
      u_dut.ras_count[k*RAS_CNT_W+:RAS_CNT_W] = 32'hFFFF_FF00;
      m_count[k] = 64'hFFFF_FF00;
    end
    u_dut.ras_cancel_count = 32'hFFFF_FFF8;
    m_cancel = 64'hFFFF_FFF8;
    while (cycle < 3 * run_cycles / 4) @(posedge clk);

    // Reset in mid-traffic
    $display("tb_ras: reset in mid-traffic");
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    density = 20;
    while (cycle < run_cycles) @(posedge clk);

    $display("tb_ras: events %0d, logs %0d, overflows %0d, saturated %0d, irq cycles %0d",
             n_events, n_logs, n_overflow, n_saturated, n_irq);
    $display("tb_ras: cancels %0d, cancel clears %0d, cancel saturated %0d", n_cancels,
             n_cancel_clears, n_cancel_saturated);
    if (n_saturated == 0 || n_overflow == 0 || n_logs < 10 || n_irq == 0)
      fail("scenarios not all exercised");
    if (n_cancel_saturated == 0 || n_cancel_clears < 10 || n_cancels < 100)
      fail("cancel scenarios not all exercised");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (1000000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
