// Round-robin arbiter testbench

// Check one arbiter size
module tb_rr_arb_lane #(
    parameter int N = 8
) (
    input logic clk,
    input logic rst_n,
    input longint cycle,
    input int unsigned req_percent,
    input bit hold,
    input int unsigned advance_percent,
    input int unsigned same_weight,
    input int unsigned late_weight,
    input int unsigned free_weight,
    output longint checks,
    output longint grants,
    output longint wraps,
    output longint worst_waits
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;

  typedef enum int {
    SRC_SAME,
    SRC_LATE,
    SRC_FREE
  } source_e;

  bit [N-1:0] req;
  logic advance;
  logic [IDX_W-1:0] advance_idx;
  logic any;
  logic [IDX_W-1:0] pick;

  pst_rr_arb #(
      .N(N)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .advance(advance),
      .advance_idx(advance_idx),
      .any(any),
      .pick(pick)
  );

  // Keep the drawn stimulus
  source_e source;
  bit advance_draw;
  bit [IDX_W-1:0] free_idx;
  bit any_q;
  bit [IDX_W-1:0] pick_q;
  bit [N-1:0] granted_q;

  // Report the grant at once (walk requests), a cycle late (fills and forwards) or at any index
  always_comb begin
    case (source)
      SRC_SAME: begin
        advance = any && advance_draw;
        advance_idx = pick;
      end
      SRC_LATE: begin
        advance = any_q && advance_draw;
        advance_idx = pick_q;
      end
      default: begin
        advance = advance_draw;
        advance_idx = free_idx;
      end
    endcase
  end

  // Keep the reference pointer and the wait counts
  int pointer;
  bit known;
  int passed[N];
  bit clean[N];

  initial begin
    req = '0;
    source = SRC_SAME;
    advance_draw = 0;
    free_idx = '0;
    any_q = 0;
    pick_q = '0;
    granted_q = '0;
    pointer = 0;
    known = 0;
    checks = 0;
    grants = 0;
    wraps = 0;
    worst_waits = 0;
    for (int i = 0; i < N; i++) begin
      passed[i] = 0;
      clean[i] = 0;
    end
  end

  task automatic fail(input string msg);
    $display("TEST FAILED: N=%0d: %s (cycle %0d, req %b, model pointer %0d)", N, msg, cycle, req,
             pointer);
    $finish;
  endtask

  function automatic int expected_pick(bit [N-1:0] r, int p);
    for (int k = 0; k < N; k++) begin
      int i;
      i = (p + k) % N;
      if (r[i]) return i;
    end
    return -1;
  endfunction

  function automatic source_e draw_source();
    int unsigned roll;
    roll = $urandom_range(same_weight + late_weight + free_weight - 1);
    if (roll < same_weight) return SRC_SAME;
    if (roll < same_weight + late_weight) return SRC_LATE;
    return SRC_FREE;
  endfunction

  // Draw the next inputs
  always @(negedge clk) begin
    for (int i = 0; i < N; i++) begin
      bit keep;
      keep = hold && req[i] && !granted_q[i];
      req[i] = keep || ($urandom_range(99) < req_percent);
    end
    source = draw_source();
    advance_draw = $urandom_range(99) < advance_percent;
    free_idx = IDX_W'($urandom_range(N - 1));
  end

  // Clear the pointer on reset
  always @(negedge rst_n) begin
    pointer = 0;
    known = 1;
    for (int i = 0; i < N; i++) begin
      passed[i] = 0;
      clean[i] = 0;
    end
  end

  // Check the pick and move the reference pointer
  always @(posedge clk) begin
    if (known) begin
      int expected;
      expected = expected_pick(req, pointer);
      checks++;

      // Check the grant
      if (any !== (|req)) fail($sformatf("any %b for req %b", any, req));
      if (|req) begin
        if (pick >= N || !req[pick]) fail($sformatf("pick %0d is not requesting", pick));
        if (pick != expected) fail($sformatf("pick %0d, expected %0d", pick, expected));
      end
      if (rst_n && advance && advance_idx >= N)
        fail($sformatf("testbench reported index %0d as granted", advance_idx));

      // Count the grants that pass a held requester. A window counts only while every grant
      // is reported at once, because a late or free report can move the pointer behind it.
      if (rst_n && advance) begin
        for (int i = 0; i < N; i++) begin
          if (!req[i] || advance_idx == i) begin
            passed[i] = 0;
            clean[i]  = 1;
          end else if (source != SRC_SAME) begin
            clean[i] = 0;
          end else begin
            passed[i]++;
            if (clean[i] && passed[i] > N - 1)
              fail($sformatf("requester %0d passed by %0d grants", i, passed[i]));
            if (clean[i] && passed[i] == N - 1) worst_waits++;
          end
        end
      end else begin
        for (int i = 0; i < N; i++) begin
          if (!req[i]) begin
            passed[i] = 0;
            clean[i]  = 1;
          end
        end
      end

      // Move the reference pointer past the reported index
      if (!rst_n) begin
        pointer = 0;
      end else if (advance) begin
        grants++;
        if (advance_idx == N - 1) wraps++;
        pointer = (int'(advance_idx) + 1) % N;
      end
    end

    // Register the pick as the fill and forward users do
    any_q <= any;
    pick_q <= pick;
    granted_q <= (rst_n && advance && advance_idx < N) ? N'(1) << advance_idx : '0;
  end

endmodule

module tb_rr_arb;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;
  initial #1 rst_n = 1'b0;

  int unsigned seed = 1;
  int unsigned run_cycles = 50000;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Traffic of the current phase
  int unsigned req_percent = 20;
  bit hold = 0;
  int unsigned advance_percent = 70;
  int unsigned same_weight = 1;
  int unsigned late_weight = 0;
  int unsigned free_weight = 0;

  // Sizes of the slice (NUM_WAITERS, NUM_MSHRS), of the MSHR proof and in between
  localparam int NUM_LANES = 6;
  localparam int SIZES[NUM_LANES] = '{16, 8, 5, 3, 2, 1};

  longint checks[NUM_LANES];
  longint grants[NUM_LANES];
  longint wraps[NUM_LANES];
  longint worst_waits[NUM_LANES];

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    tb_rr_arb_lane #(
        .N(SIZES[k])
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .cycle(cycle),
        .req_percent(req_percent),
        .hold(hold),
        .advance_percent(advance_percent),
        .same_weight(same_weight),
        .late_weight(late_weight),
        .free_weight(free_weight),
        .checks(checks[k]),
        .grants(grants[k]),
        .wraps(wraps[k]),
        .worst_waits(worst_waits[k])
    );
  end

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $finish;
  endtask

  task automatic phase(input string name, input longint end_cycle, input int unsigned requests,
                       input bit held, input int unsigned advances, input int unsigned same,
                       input int unsigned late, input int unsigned free);
    @(negedge clk);
    $display("tb_rr_arb: [%0d] %s", cycle, name);
    req_percent = requests;
    hold = held;
    advance_percent = advances;
    same_weight = same;
    late_weight = late;
    free_weight = free;
    while (cycle < end_cycle) @(posedge clk);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($urandom(seed));
    $display("tb_rr_arb: seed %0d, %0d cycles, sizes 16 8 5 3 2 1", seed, run_cycles);
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Run the traffic phases
    phase("sparse requests, grant reported at once", run_cycles / 8, 20, 0, 70, 1, 0, 0);
    phase("held requests, grant reported at once", run_cycles / 4, 15, 1, 80, 1, 0, 0);
    phase("every requester held, every pick granted", 3 * run_cycles / 8, 100, 1, 100, 1, 0, 0);
    phase("grant reported a cycle late", run_cycles / 2, 50, 0, 90, 0, 1, 0);
    phase("any index reported", 5 * run_cycles / 8, 50, 0, 50, 0, 0, 1);
    phase("mixed reports", 3 * run_cycles / 4, 40, 1, 60, 2, 1, 1);

    // Reset in mid-traffic, off the clock edge
    $display("tb_rr_arb: [%0d] reset in mid-traffic", cycle);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    phase("mixed reports after reset", run_cycles, 40, 0, 60, 2, 1, 1);

    // Report each size
    for (int k = 0; k < NUM_LANES; k++) begin
      $display("tb_rr_arb: N=%0d: %0d picks checked, %0d grants, %0d wraps, %0d waits of N-1 grants",
               SIZES[k], checks[k], grants[k], wraps[k], worst_waits[k]);
      if (checks[k] < run_cycles - 10 || grants[k] == 0 || wraps[k] == 0)
        fail($sformatf("N=%0d: scenarios not all exercised", SIZES[k]));
      if (SIZES[k] > 1 && worst_waits[k] == 0)
        fail($sformatf("N=%0d: no requester waited the longest round", SIZES[k]));
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #1;
    repeat (2 * run_cycles + 1000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
