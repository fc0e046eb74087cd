// Shootdown unit testbench

`timescale 1ns / 1ps

module tb_sdn;

  parameter NUM_CORES = 8;
  parameter NUM_SLICES = 4;

  localparam NUM_TLBS = 2 * NUM_CORES;
  localparam NUM_AGENTS = NUM_TLBS + NUM_SLICES + 2;
  localparam NUM_OLD = NUM_TLBS + NUM_SLICES + 2;
  localparam BOUND = 48;
  localparam WATCHDOG = 400;
  localparam STRAGGLER_DELAY = 20;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  reg [NUM_CORES-1:0] inv_req_valid;
  wire [NUM_CORES-1:0] inv_req_ready;
  reg [NUM_CORES*4-1:0] inv_req_type;
  reg [NUM_CORES*48-1:0] inv_req_addr;
  reg [NUM_CORES*12-1:0] inv_req_tagid;
  reg [NUM_CORES*16-1:0] inv_req_vmid;
  wire [NUM_CORES-1:0] inv_done;
  wire bc_valid;
  wire [67:0] bc_desc;
  wire [2:0] bc_epoch;
  wire bc_first;
  wire bc_last;
  wire bc_single;
  wire [2:0] epoch;
  wire [NUM_AGENTS-1:0] ack;
  reg [NUM_OLD-1:0] old_fill;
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

  bind pst_sdn pst_sdn_sva #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) u_sdn_sva (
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
      .l1_inv_ack(l1_inv_ack),
      .slice_inv_ack(slice_inv_ack),
      .pwc_inv_ack(pwc_inv_ack),
      .walk_inv_ack(walk_inv_ack),
      .l1_old_fill(l1_old_fill),
      .xbar_old_fill(xbar_old_fill),
      .slice_old_fill(slice_old_fill),
      .walk_old_fill(walk_old_fill),
      .ras_valid(ras_valid),
      .ras_event(ras_event)
  );

  always #1 clk = ~clk;

  // Test settings
  string test_name;
  integer seed;
  integer num_cycles;
  integer errors;
  integer cycle;

  // Agent timing, in cycles after bc_last
  integer l1_delay_min;
  integer l1_delay_max;
  integer slice_delay_min;
  integer slice_delay_max;
  integer other_delay_max;

  // Stimulus knobs
  integer issue_percent;
  integer reserved_percent;
  integer old_fill_percent;
  integer old_fill_max_len;
  integer by_va_only;
  integer straggler;
  integer stimulus_on;

  // Command model
  reg [NUM_CORES-1:0] outstanding;
  reg [NUM_CORES-1:0] broadcast;
  reg [NUM_CORES-1:0] reserved;
  reg [67:0] model_desc[NUM_CORES];
  reg [47:0] model_addr[NUM_CORES];
  integer issue_cycle[NUM_CORES];
  integer accept_cycle[NUM_CORES];
  integer batch_of[NUM_CORES];
  integer accepted_count;
  integer done_count;
  integer reserved_count;
  integer batch_count;
  integer max_latency;
  integer max_by_va_latency;
  integer total_latency;
  integer last_done_cycle;

  // Batch model
  reg batch_active;
  reg batch_last_seen;
  reg [NUM_AGENTS-1:0] batch_acked;
  reg [NUM_CORES-1:0] batch_cores;
  reg [NUM_CORES-1:0] batch_expect;
  integer batch_size;
  integer since_last;
  integer agent_delay[NUM_AGENTS];
  reg [2:0] model_epoch;
  reg old_prev;

  // Old-fill pulses
  integer old_left[NUM_OLD];

  // Drive acknowledgments, the delay is counted from the bc_last cycle
  genvar agent_gen;
  generate
    for (agent_gen = 0; agent_gen < NUM_AGENTS; agent_gen++) begin : g_agent
      assign ack[agent_gen] = bc_first ? (bc_last && agent_delay[agent_gen] == 0) :
          (batch_active && !batch_acked[agent_gen] && (bc_last ? (agent_delay[agent_gen] == 0) :
           (batch_last_seen && since_last == agent_delay[agent_gen])));
    end
  endgenerate

  function automatic integer pick(input integer low, input integer high);
    pick = low + $urandom_range(high - low);
  endfunction

  function automatic bit is_by_va(input [3:0] kind);
    is_by_va = (kind == 4'd0) || (kind == 4'd4) || (kind == 4'd6);
  endfunction

  task automatic fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // Load one command on a core
  task automatic drive_command(input integer core, input [3:0] kind);
    reg [47:0] address;
    address = {$urandom, $urandom};
    inv_req_valid[core] <= 1'b1;
    inv_req_type[core*4+:4] <= kind;
    inv_req_addr[core*48+:48] <= address;
    inv_req_tagid[core*12+:12] <= 12'($urandom);
    inv_req_vmid[core*16+:16] <= 16'($urandom);
    issue_cycle[core] = cycle + 1;
  endtask

  function automatic [3:0] random_kind();
    integer roll;
    roll = $urandom_range(99);
    if (roll < reserved_percent) random_kind = 4'(8 + $urandom_range(7));
    else if (by_va_only != 0) random_kind = (roll & 1) ? 4'd0 : 4'd4;
    else random_kind = 4'($urandom_range(7));
  endfunction

  // Draw the agent delays of the next batch
  task automatic draw_delays();
    integer agent;
    for (agent = 0; agent < NUM_AGENTS; agent++) begin
      if (agent < NUM_TLBS) agent_delay[agent] = pick(l1_delay_min, l1_delay_max);
      else if (agent < NUM_TLBS + NUM_SLICES)
        agent_delay[agent] = pick(slice_delay_min, slice_delay_max);
      else agent_delay[agent] = pick(0, other_delay_max);
    end
    if (straggler >= 0) agent_delay[straggler] = STRAGGLER_DELAY;
  endtask

  // Print a cycle trace on request
  integer trace;
  always @(posedge clk) begin
    if (trace != 0 && rst_n) begin
      $display("[%0d] v=%b r=%b done=%b bc=%b f=%b l=%b ep=%0d ack=%b old=%b", cycle, inv_req_valid,
               inv_req_ready, inv_done, bc_valid, bc_first, bc_last, epoch, ack, old_fill);
    end
  end

  // Check and model one clock edge
  always @(posedge clk) begin
    integer core;
    integer agent;
    integer source;
    integer latency;
    reg [NUM_CORES-1:0] expect_batch;
    reg old_now;
    reg found;
    if (!rst_n) begin
      cycle <= cycle + 1;
    end else begin
      old_now = |old_fill;

      // Check the start of a batch
      if (bc_first) begin
        if (batch_active) fail("batch started before the previous batch completed");
        if (old_prev) fail("batch started while an old fill was held");
        if (bc_epoch != 3'(model_epoch + 1))
          fail($sformatf("epoch %0d, expected %0d", bc_epoch, 3'(model_epoch + 1)));
        model_epoch  = bc_epoch;
        expect_batch = '0;
        for (core = 0; core < NUM_CORES; core++) begin
          if (outstanding[core] && !reserved[core] && !broadcast[core] && accept_cycle[core] <= cycle - 2) begin
            expect_batch[core] = 1'b1;
          end
        end
        batch_expect = expect_batch;
        batch_active = 1'b1;
        batch_last_seen = 1'b0;
        batch_acked = '0;
        batch_cores = '0;
        batch_size = 0;
        batch_count++;
      end
      if (epoch != model_epoch) fail("epoch output changed outside a batch start");

      // Match each descriptor to a waiting command
      if (bc_valid) begin
        if (!batch_active) fail("descriptor outside a batch");
        if (bc_epoch != model_epoch) fail("bc_epoch differs from the batch epoch");
        found = 1'b0;
        for (core = 0; core < NUM_CORES; core++) begin
          if (!found && outstanding[core] && !reserved[core] && !broadcast[core] &&
              model_desc[core] == bc_desc) begin
            found = 1'b1;
            broadcast[core] = 1'b1;
            batch_cores[core] = 1'b1;
            batch_of[core] = batch_count;
          end
        end
        if (!found) fail($sformatf("descriptor %h matches no waiting command", bc_desc));
        batch_size++;
        if (bc_single != (bc_first && bc_last)) fail("bc_single wrong");
        if (bc_last) begin
          batch_last_seen = 1'b1;
          since_last = 0;
        end
      end
      if (bc_first || bc_last) begin
        if (!bc_valid) fail("bc_first or bc_last without bc_valid");
      end
      if (bc_last && batch_active && batch_cores != batch_expect) begin
        fail($sformatf("batch held cores %b, expected %b", batch_cores, batch_expect));
      end

      // Record acknowledgments
      if (|ack) begin
        batch_acked = batch_acked | ack;
      end

      // Check completions
      for (core = 0; core < NUM_CORES; core++) begin
        if (inv_done[core]) begin
          if (inv_req_ready[core]) fail($sformatf("core %0d ready in its inv_done cycle", core));
          if (!outstanding[core]) begin
            fail($sformatf("core %0d completion without a command", core));
          end else begin
            latency = cycle - issue_cycle[core] + 1;
            if (reserved[core]) begin
              if (!ras_valid || ras_event[2:0] != 3'd7 || ras_event[5:3] != core[2:0] ||
                  ras_event[53:6] != model_addr[core]) begin
                fail($sformatf("core %0d reserved type without a matching error event", core));
              end
              reserved_count++;
            end else begin
              if (!broadcast[core]) fail($sformatf("core %0d completed without a broadcast", core));
              else if (!(&batch_acked) || !batch_active || !batch_cores[core]) begin
                fail($sformatf("core %0d completed before every acknowledgment", core));
              end
              if (latency > max_latency) max_latency = latency;
              if (is_by_va(model_desc[core][3:0]) && latency > max_by_va_latency)
                max_by_va_latency = latency;
              total_latency += latency;
            end
            outstanding[core] = 1'b0;
            broadcast[core]   = 1'b0;
            done_count++;
            last_done_cycle = cycle;
          end
        end
      end
      if (batch_active && batch_last_seen && (&batch_acked)) begin
        if ((inv_done & batch_cores) != '0) begin
          if ((inv_done & batch_cores) != batch_cores) fail("batch completions not together");
          batch_active = 1'b0;
          draw_delays();
        end
      end
      if (ras_valid && (inv_done & reserved) == '0)
        fail("error event without a reserved completion");

      // Record accepted commands
      for (core = 0; core < NUM_CORES; core++) begin
        if (inv_req_valid[core] && inv_req_ready[core]) begin
          if (outstanding[core]) fail($sformatf("core %0d accepted a second command", core));
          outstanding[core] = 1'b1;
          broadcast[core] = 1'b0;
          reserved[core] = inv_req_type[core*4+3];
          model_desc[core] = {
            inv_req_vmid[core*16+:16],
            inv_req_tagid[core*12+:12],
            inv_req_addr[core*48+12+:36],
            inv_req_type[core*4+:4]
          };
          model_addr[core] = inv_req_addr[core*48+:48];
          accept_cycle[core] = cycle;
          accepted_count++;
          inv_req_valid[core] <= 1'b0;
        end
      end

      // Check the bound and the watchdog
      for (core = 0; core < NUM_CORES; core++) begin
        if (outstanding[core] && cycle - issue_cycle[core] > WATCHDOG) begin
          fail($sformatf(
               "watchdog: core %0d command waiting %0d cycles", core, cycle - issue_cycle[core]));
          issue_cycle[core] = cycle;
        end
      end

      // Advance the agents
      if (batch_last_seen) since_last++;

      // Issue new commands
      if (stimulus_on != 0) begin
        for (core = 0; core < NUM_CORES; core++) begin
          if (!outstanding[core] && !inv_req_valid[core] && $urandom_range(
                  99
              ) < issue_percent) begin
            drive_command(core, random_kind());
          end
        end
      end

      // Drive old-fill pulses
      for (source = 0; source < NUM_OLD; source++) begin
        if (old_left[source] > 0) old_left[source]--;
        else if (old_fill_percent > 0 && $urandom_range(999) < old_fill_percent) begin
          old_left[source] = pick(1, old_fill_max_len);
        end
        old_fill[source] <= (old_left[source] > 0);
      end

      old_prev = old_now;
      cycle <= cycle + 1;
    end
  end

  // End a run that hangs, so that a wait for a completion cannot stall the test
  always @(posedge clk) begin
    if (cycle > num_cycles + 100000) begin
      $display("TEST FAILED: cycle watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic wait_cycles(input integer count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until every command has completed
  task automatic drain();
    integer waited;
    stimulus_on = 0;
    waited = 0;
    while ((outstanding != '0 || inv_req_valid != '0) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (outstanding != '0 || inv_req_valid != '0) fail("commands left outstanding at the end");
  endtask

  task automatic set_agents(input integer l1_min, input integer l1_max, input integer s_min,
                            input integer s_max, input integer other_max);
    l1_delay_min = l1_min;
    l1_delay_max = l1_max;
    slice_delay_min = s_min;
    slice_delay_max = s_max;
    other_delay_max = other_max;
    if (!batch_active) draw_delays();
  endtask

  // Single INVLPG on an idle unit
  task automatic test_single();
    integer start;
    $display("[%0d] single INVLPG", cycle);
    set_agents(2, 2, 11, 11, 2);
    @(posedge clk);
    drive_command(0, 4'd0);
    start = done_count;
    while (done_count == start) @(posedge clk);
    $display("PERF sdn_single_latency_cycles=%0d", last_done_cycle - issue_cycle[0] + 1);
    if (last_done_cycle - issue_cycle[0] + 1 > BOUND) fail("single INVLPG over the bound");
    wait_cycles(4);
  endtask

  // Every core issues in the same cycle
  task automatic test_all_at_once();
    integer core;
    integer batches_before;
    integer worst;
    $display("[%0d] %0d INVLPGs in one cycle", cycle, NUM_CORES);
    set_agents(1, 3, 11, 11, 2);
    batches_before = batch_count;
    @(posedge clk);
    for (core = 0; core < NUM_CORES; core++) drive_command(core, 4'd0);
    @(posedge clk);
    while (outstanding != '0 || inv_req_valid != '0) @(posedge clk);
    worst = 0;
    for (core = 0; core < NUM_CORES; core++) begin
      if (last_done_cycle - issue_cycle[core] + 1 > worst)
        worst = last_done_cycle - issue_cycle[core] + 1;
    end
    $display("PERF sdn_all_cores_latency_cycles=%0d batches=%0d", worst,
             batch_count - batches_before);
    if (batch_count - batches_before != 1) fail("simultaneous commands were not batched together");
    if (worst > BOUND) fail("simultaneous INVLPGs over the bound");
    wait_cycles(4);
  endtask

  // Reserved types complete without a broadcast
  task automatic test_reserved();
    integer core;
    integer batches_before;
    $display("[%0d] reserved types", cycle);
    batches_before = batch_count;
    @(posedge clk);
    for (core = 0; core < NUM_CORES; core++) drive_command(core, 4'(8 + (core % 8)));
    @(posedge clk);
    while (outstanding != '0 || inv_req_valid != '0) @(posedge clk);
    if (batch_count != batches_before) fail("reserved type started a batch");
    if (last_done_cycle - issue_cycle[NUM_CORES-1] + 1 > NUM_CORES + 3) begin
      fail("reserved completions too slow");
    end
    wait_cycles(4);
  endtask

  // Old fills hold the next batch back
  task automatic test_gate();
    integer hold;
    integer batches_before;
    integer source;
    $display("[%0d] old-fill gate", cycle);
    set_agents(1, 2, 3, 5, 1);
    for (source = 0; source < NUM_OLD; source++) old_left[source] = 0;
    source = $urandom_range(NUM_OLD - 1);
    old_left[source] = 30;
    old_fill[source] <= 1'b1;
    @(posedge clk);
    batches_before = batch_count;
    drive_command(NUM_CORES - 1, 4'd4);
    for (hold = 0; hold < 25; hold++) begin
      @(posedge clk);
      if (batch_count != batches_before) fail("batch started under an old fill");
    end
    while (outstanding != '0 || inv_req_valid != '0) @(posedge clk);
    if (batch_count != batches_before + 1) fail("gated command was not broadcast once");
    wait_cycles(4);
  endtask

  // Each agent in turn acknowledges last
  task automatic test_stragglers();
    integer agent;
    integer start;
    $display("[%0d] each agent acknowledging last", cycle);
    for (agent = 0; agent < NUM_AGENTS; agent++) begin
      straggler = agent;
      set_agents(0, 3, 0, 3, 3);
      @(posedge clk);
      drive_command(agent % NUM_CORES, 4'($urandom_range(7)));
      start = done_count;
      while (done_count == start) @(posedge clk);
      if (last_done_cycle - issue_cycle[agent%NUM_CORES] + 1 < STRAGGLER_DELAY) begin
        fail($sformatf("agent %0d: completion before its acknowledgment", agent));
      end
    end
    straggler = -1;
    wait_cycles(4);
  endtask

  // Random commands, delays and old fills
  task automatic test_random(input integer cycles);
    $display("[%0d] random traffic for %0d cycles", cycle, cycles);
    stimulus_on = 1;
    wait_cycles(cycles);
    drain();
  endtask

  initial begin
    integer agent;
    integer source;
    errors = 0;
    cycle = 0;
    seed = 1;
    num_cycles = 20000;
    test_name = "directed";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", num_cycles));
    void'($value$plusargs("test=%s", test_name));
    trace = $test$plusargs("trace") ? 1 : 0;
    void'($urandom(seed));
    $display("tb_sdn: test %s seed %0d cores %0d slices %0d", test_name, seed, NUM_CORES,
             NUM_SLICES);

    inv_req_valid = '0;
    inv_req_type = '0;
    inv_req_addr = '0;
    inv_req_tagid = '0;
    inv_req_vmid = '0;
    old_fill = '0;
    outstanding = '0;
    broadcast = '0;
    reserved = '0;
    batch_active = 1'b0;
    batch_last_seen = 1'b0;
    batch_acked = '0;
    batch_cores = '0;
    batch_expect = '0;
    since_last = 0;
    model_epoch = 3'd0;
    old_prev = 1'b0;
    accepted_count = 0;
    done_count = 0;
    reserved_count = 0;
    batch_count = 0;
    max_latency = 0;
    max_by_va_latency = 0;
    total_latency = 0;
    last_done_cycle = 0;
    issue_percent = 0;
    reserved_percent = 0;
    old_fill_percent = 0;
    old_fill_max_len = 1;
    by_va_only = 0;
    straggler = -1;
    stimulus_on = 0;
    for (agent = 0; agent < NUM_AGENTS; agent++) agent_delay[agent] = 0;
    for (source = 0; source < NUM_OLD; source++) old_left[source] = 0;
    set_agents(1, 3, 11, 11, 2);
    draw_delays();

    // Assert reset with an edge so the asynchronous reset acts at once
    #0.1 rst_n = 1'b0;
    // Reset with every input random
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    if (test_name == "directed") begin
      test_single();
      test_all_at_once();
      test_reserved();
      test_gate();
      test_stragglers();
      test_single();
    end else if (test_name == "random") begin
      set_agents(0, 20, 0, 20, 20);
      issue_percent = 20;
      reserved_percent = 10;
      old_fill_percent = 3;
      old_fill_max_len = 12;
      test_random(num_cycles);
    end else if (test_name == "bound") begin
      // Model the slices' by-VA probe pipeline and keep old fills short
      set_agents(1, 3, 9, 13, 3);
      issue_percent = 100;
      reserved_percent = 0;
      by_va_only = 1;
      old_fill_percent = 2;
      old_fill_max_len = 3;
      test_random(num_cycles);
      $display("PERF sdn_by_va_max_latency_cycles=%0d bound=%0d", max_by_va_latency, BOUND);
      if (max_by_va_latency > BOUND) fail("single-page invalidation over the bound");
    end else if (test_name == "reset") begin
      set_agents(0, 4, 5, 12, 4);
      issue_percent = 40;
      reserved_percent = 10;
      stimulus_on = 1;
      wait_cycles(57);
      $display("[%0d] reset in mid-traffic", cycle);
      rst_n = 1'b0;
      stimulus_on = 0;
      inv_req_valid = '0;
      $display("[%0d] %0d commands abandoned by the reset", cycle, $countones(outstanding));
      accepted_count -= $countones(outstanding);
      outstanding = '0;
      broadcast = '0;
      batch_active = 1'b0;
      batch_last_seen = 1'b0;
      model_epoch = 3'd0;
      old_prev = 1'b0;
      #0.5;
      if (inv_req_ready != '0 || inv_done != '0 || bc_valid || ras_valid)
        fail("outputs active in reset");
      repeat (3) @(posedge clk);
      if (inv_req_ready != '0 || inv_done != '0 || bc_valid || ras_valid)
        fail("outputs active in reset");
      @(negedge clk);
      rst_n = 1'b1;
      // Present a command in the first cycle after reset
      inv_req_valid[0] = 1'b1;
      inv_req_type[3:0] = 4'd0;
      inv_req_addr[47:0] = 48'h1234_5678_9000;
      issue_cycle[0] = cycle;
      test_random(2000);
    end else begin
      fail($sformatf("unknown test %s", test_name));
    end

    drain();
    $display("tb_sdn: %0d accepted, %0d completed, %0d reserved, %0d batches", accepted_count,
             done_count, reserved_count, batch_count);
    if (done_count > 0) begin
      $display("PERF sdn_%s_max_latency_cycles=%0d mean=%0d", test_name, max_latency,
               total_latency / (done_count - reserved_count > 0 ? done_count - reserved_count : 1));
    end
    if (accepted_count != done_count) fail("accepted and completed counts differ");
    if (accepted_count == 0) fail("no command was accepted");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
