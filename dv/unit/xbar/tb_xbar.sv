// Miss crossbar testbench

module tb_xbar;

  parameter NUM_CORES = 8;
  parameter NUM_SLICES = 4;

  `include "pst_defs.vh"

  localparam NUM_TLBS = 2 * NUM_CORES;
  localparam NUM_MQ = 8;
  localparam RUN_CYCLES = 40000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg [NUM_TLBS-1:0] l1_mreq_valid;
  wire [NUM_TLBS-1:0] l1_mreq_ready;
  reg [NUM_TLBS*MREQ_W-1:0] l1_mreq;
  wire [NUM_SLICES-1:0] sreq_valid;
  wire [NUM_SLICES*SREQ_W-1:0] sreq;
  reg [NUM_SLICES-1:0] sreq_credit;
  reg [NUM_SLICES-1:0] ret_pre_valid;
  reg [NUM_SLICES*TLB_ID_W-1:0] ret_pre_dest;
  reg [NUM_SLICES*MQ_ID_W-1:0] ret_pre_mqid;
  reg [NUM_SLICES-1:0] ret_valid;
  reg [NUM_SLICES*TLB_ID_W-1:0] ret_dest;
  reg [NUM_SLICES*MQ_ID_W-1:0] ret_mqid;
  reg [NUM_SLICES*RREC_W-1:0] ret_rec;
  wire [NUM_SLICES-1:0] ret_credit;
  wire [NUM_TLBS-1:0] notice_valid;
  wire [NUM_TLBS*MQ_ID_W-1:0] notice_mqid;
  wire [NUM_TLBS-1:0] fill_valid;
  wire [NUM_TLBS*MQ_ID_W-1:0] fill_mqid;
  wire [NUM_TLBS*RREC_W-1:0] fill_rec;
  reg [EPOCH_W-1:0] sdn_epoch;
  reg sdn_bc_valid;
  wire old_fill;

  pst_xbar #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) dut (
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

  // Slice of a page by bit groups of log2(NUM_SLICES) bits
  function automatic int ref_slice(bit [35:0] vpn);
    int bits = 0;
    int fold = 0;
    int n = NUM_SLICES;
    while (n > 1) begin
      bits++;
      n = n / 2;
    end
    if (bits == 0) return 0;
    for (int base = 0; base < 36; base += bits) begin
      int group = 0;
      for (int b = 0; b < bits; b++) if (base + b < 36) group |= int'(vpn[base+b]) << b;
      fold ^= group;
    end
    return fold;
  endfunction

  int cycle = 0;
  int errors = 0;
  int seed;
  string test_name;

  task automatic fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    errors++;
    if (errors > 10) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  // Requester state
  bit busy[NUM_TLBS][NUM_MQ];
  bit [MREQ_W-1:0] payload[NUM_TLBS][NUM_MQ];
  int want_slice[NUM_TLBS][NUM_MQ];
  int cancels[NUM_TLBS][NUM_MQ];
  int answered[NUM_TLBS][NUM_MQ];
  bit hold[NUM_TLBS];
  int hold_mq[NUM_TLBS];
  bit routed_due[NUM_SLICES];
  int routed_tlb[NUM_SLICES];
  int routed_mq[NUM_SLICES];
  bit notice_due[NUM_TLBS];
  int notice_mq[NUM_TLBS];

  // Slice models
  typedef struct {
    int tlb;
    int mq;
  } job_t;
  job_t inq[NUM_SLICES][$];
  job_t ready_q[NUM_SLICES][$];
  int ret_cred[NUM_SLICES];
  bit rec_due[NUM_SLICES];
  job_t rec_job[NUM_SLICES];
  int pre_cycle[NUM_TLBS][NUM_MQ];

  // Records inside the crossbar, for the old-fill check
  typedef struct {
    int tlb;
    int mq;
    bit [EPOCH_W-1:0] epoch;
    int captured;
  } held_t;
  held_t held[$];

  int p_req = 50;
  int p_pop = 60;
  int p_pre = 60;
  int p_cancel = 5;
  int p_bc = 5;
  bit clear_marks = 0;
  int n_crossed = 0;
  int n_uncrossed = 0;
  int p_old = 10;
  int n_req = 0;
  int n_fill = 0;
  int n_cancel = 0;
  int min_lat = 1000;
  int max_lat = 0;
  int old_checks = 0;
  bit in_reset = 1;

  always @(posedge clk) tick();

  // One clock edge: sample outputs, then drive inputs with NBAs
  task automatic tick();
    bit expect_old;
    cycle++;
    sreq_credit   <= '0;
    ret_pre_valid <= '0;
    ret_valid     <= '0;

    if (!in_reset) begin
      // Old-fill flag against the records held inside
      expect_old = 0;
      foreach (held[i]) if (held[i].captured < cycle && held[i].epoch != sdn_epoch) expect_old = 1;
      if (old_fill != expect_old)
        fail($sformatf("old_fill %0d, expected %0d", old_fill, expect_old));
      if (expect_old) old_checks++;

      // Fills and notices at each TLB
      for (int t = 0; t < NUM_TLBS; t++) begin
        if (fill_valid[t]) begin
          int q = fill_mqid[t*MQ_ID_W+:MQ_ID_W];
          bit [RREC_W-1:0] r = fill_rec[t*RREC_W+:RREC_W];
          if (!notice_due[t] || notice_mq[t] != q) fail("fill without its notice");
          if (!busy[t][q]) fail("fill for an idle miss-queue ID");
          if (r[RREC_PPN_LSB+:PN_W] != {24'd0, 4'(t), 3'(q), 1'b1, 4'd0})
            fail("fill carries another request's record");
          busy[t][q] = 0;
          answered[t][q]++;
          n_fill++;
          for (int i = 0; i < held.size(); i++) begin
            if (held[i].tlb == t && held[i].mq == q) begin
              held.delete(i);
              break;
            end
          end
        end else if (notice_due[t]) begin
          if (cancels[t][notice_mq[t]] == 0) fail("notice without a fill");
          else cancels[t][notice_mq[t]]--;
        end
        notice_due[t] = notice_valid[t];
        notice_mq[t]  = notice_mqid[t*MQ_ID_W+:MQ_ID_W];
        if (notice_valid[t] && cancels[t][notice_mq[t]] == 0) begin
          // Cycles from the announcement to the notice
          int lat = cycle - 1 - pre_cycle[t][notice_mq[t]];
          if (lat < min_lat) min_lat = lat;
          if (lat > max_lat) max_lat = lat;
        end
      end

      // Requests routed last cycle must appear at their slice
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (sreq_valid[s]) begin
          bit [SREQ_W-1:0] x = sreq[s*SREQ_W+:SREQ_W];
          int t = x[SREQ_SRC_LSB+:TLB_ID_W];
          int q = x[MREQ_MQID_LSB+:MQ_ID_W];
          job_t j;
          if (!routed_due[s] || routed_tlb[s] != t || routed_mq[s] != q)
            fail("slice request does not match the accepted miss");
          // The register's broadcast sets the mark, whatever the miss carried
          if (x[SREQ_MREQ_LSB+:MREQ_W] != (payload[t][q] | (MREQ_W'(sdn_bc_valid) << MREQ_MARK_LSB)))
            fail("slice request payload changed");
          if (!payload[t][q][MREQ_MARK_LSB]) begin
            if (sdn_bc_valid) n_crossed++;
            else n_uncrossed++;
          end
          if (inq[s].size() >= SLICE_INQ_DEPTH) fail("input queue overrun, credit not respected");
          j.tlb = t;
          j.mq  = q;
          inq[s].push_back(j);
        end else if (routed_due[s]) fail("accepted miss did not reach its slice");
        routed_due[s] = 0;
      end

      // Accepted misses
      for (int t = 0; t < NUM_TLBS; t++) begin
        if (l1_mreq_valid[t] && l1_mreq_ready[t]) begin
          int s = want_slice[t][hold_mq[t]];
          if (routed_due[s])
            fail($sformatf(
                 "two misses routed to one slice in a cycle: tlb %0d slice %0d vpn %h prev tlb %0d",
                 t,
                 s,
                 payload[t][hold_mq[t]][MREQ_VPN_LSB+:PN_W],
                 routed_tlb[s]
                 ));
          routed_due[s] = 1;
          routed_tlb[s] = t;
          routed_mq[s] = hold_mq[t];
          hold[t] = 0;
          n_req++;
        end else if (l1_mreq_ready[t]) fail("ready without valid");
      end

      // Slice models: credits, queue pops, notices and records
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (ret_credit[s]) ret_cred[s]++;
        if (ret_cred[s] > XBAR_RET_CREDITS) fail("return credit overflow");

        if (rec_due[s]) begin
          bit [RREC_W-1:0] r = '0;
          int t = rec_job[s].tlb;
          int q = rec_job[s].mq;
          if (($urandom % 100) < p_cancel) begin
            // Cancel and announce again later
            cancels[t][q]++;
            n_cancel++;
            ready_q[s].push_back(rec_job[s]);
          end else begin
            held_t h;
            r[RREC_PPN_LSB+:PN_W] = {24'd0, 4'(t), 3'(q), 1'b1, 4'd0};
            r[RREC_STATUS_LSB+:STATUS_W] = STATUS_OK;
            r[RREC_EPOCH_LSB+:EPOCH_W] = (($urandom % 100) < p_old) ? sdn_epoch - 1'b1 : sdn_epoch;
            ret_valid[s] <= 1'b1;
            ret_dest[s*TLB_ID_W+:TLB_ID_W] <= TLB_ID_W'(t);
            ret_mqid[s*MQ_ID_W+:MQ_ID_W] <= MQ_ID_W'(q);
            ret_rec[s*RREC_W+:RREC_W] <= r;
            h.tlb = t;
            h.mq = q;
            h.epoch = r[RREC_EPOCH_LSB+:EPOCH_W];
            h.captured = cycle + 1;
            held.push_back(h);
          end
          rec_due[s] = 0;
        end

        if (inq[s].size() > 0 && ($urandom % 100) < p_pop) begin
          ready_q[s].push_back(inq[s].pop_front());
          sreq_credit[s] <= 1'b1;
        end

        if (ready_q[s].size() > 0 && ret_cred[s] > 0 && ($urandom % 100) < p_pre) begin
          int   k = $urandom % ready_q[s].size();
          job_t j = ready_q[s][k];
          ready_q[s].delete(k);
          ret_pre_valid[s] <= 1'b1;
          ret_pre_dest[s*TLB_ID_W+:TLB_ID_W] <= TLB_ID_W'(j.tlb);
          ret_pre_mqid[s*MQ_ID_W+:MQ_ID_W] <= MQ_ID_W'(j.mq);
          ret_cred[s]--;
          rec_due[s] = 1;
          rec_job[s] = j;
          pre_cycle[j.tlb][j.mq] = cycle;
        end
      end

      // Requesters: hold a miss until it is taken, or start a new one
      for (int t = 0; t < NUM_TLBS; t++) begin
        if (!hold[t] && ($urandom % 100) < p_req) begin
          int q = $urandom % NUM_MQ;
          if (!busy[t][q]) begin
            bit [MREQ_W-1:0] m;
            m = {$urandom, $urandom, $urandom, $urandom, $urandom};
            m[MREQ_MQID_LSB+:MQ_ID_W] = MQ_ID_W'(q);
            if (clear_marks) m[MREQ_MARK_LSB] = 1'b0;
            busy[t][q] = 1;
            payload[t][q] = m;
            want_slice[t][q] = ref_slice(m[MREQ_VPN_LSB+:PN_W]);
            hold[t] = 1;
            hold_mq[t] = q;
          end
        end
        l1_mreq_valid[t] <= hold[t];
        if (hold[t]) l1_mreq[t*MREQ_W+:MREQ_W] <= payload[t][hold_mq[t]];
      end

      if ($urandom % 500 == 0) sdn_epoch <= sdn_epoch + 1'b1;
      sdn_bc_valid <= ($urandom % 100) < p_bc;
    end
  endtask

  task automatic apply_reset();
    in_reset = 1;
    rst_n <= 1'b0;
    l1_mreq_valid <= '0;
    sdn_bc_valid <= 1'b0;
    repeat (3) @(posedge clk);
    for (int t = 0; t < NUM_TLBS; t++) begin
      hold[t] = 0;
      notice_due[t] = 0;
      for (int q = 0; q < NUM_MQ; q++) begin
        busy[t][q] = 0;
        cancels[t][q] = 0;
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      inq[s].delete();
      ready_q[s].delete();
      ret_cred[s] = XBAR_RET_CREDITS;
      rec_due[s] = 0;
      routed_due[s] = 0;
    end
    held.delete();
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("tb_xbar: test %s seed %0d, %0d cores, %0d slices", test_name, seed, NUM_CORES,
             NUM_SLICES);
    if (test_name != "random" && test_name != "light" && test_name != "reset" &&
        test_name != "crossed")
      fail($sformatf("unknown test %s", test_name));
    l1_mreq_valid = '0;
    l1_mreq = '0;
    sreq_credit = '0;
    ret_pre_valid = '0;
    ret_pre_dest = '0;
    ret_pre_mqid = '0;
    ret_valid = '0;
    ret_dest = '0;
    ret_mqid = '0;
    ret_rec = '0;
    sdn_epoch = 0;
    sdn_bc_valid = 0;
    if (test_name == "crossed") begin
      p_bc = 30;
      clear_marks = 1;
    end
    if (test_name == "light") begin
      p_req = 3;
      p_cancel = 0;
      p_pop = 100;
      p_pre = 100;
    end
    apply_reset();

    for (int k = 0; k < RUN_CYCLES / 10000; k++) begin
      repeat (10000) @(posedge clk);
      $display("[%0d] %0d misses routed, %0d fills, %0d cancelled notices", cycle, n_req, n_fill,
               n_cancel);
      if (test_name == "reset" && k < 3) begin
        $display("[%0d] reset in mid-traffic", cycle);
        apply_reset();
      end
    end

    // Drain
    p_req = 0;
    p_cancel = 0;
    repeat (2000) @(posedge clk);
    for (int t = 0; t < NUM_TLBS; t++)
    for (int q = 0; q < NUM_MQ; q++)
    if (busy[t][q]) fail($sformatf("miss %0d/%0d never filled", t, q));

    $display(
        "summary: %0d misses, %0d fills, notice after announce %0d..%0d cycles, %0d old-fill cycles",
        n_req, n_fill, min_lat, max_lat, old_checks);
    $display("PERF xbar_notice_after_announce_min %0d", min_lat);
    if (n_fill == 0) fail("no fills");
    if (min_lat != 1)
      fail($sformatf("uncontended notice took %0d cycles after the announcement", min_lat));
    if (old_checks == 0) fail("old-fill flag never exercised");
    $display("summary: %0d unmarked misses crossed a broadcast in the register, %0d did not",
             n_crossed, n_uncrossed);
    if (n_crossed == 0 || n_uncrossed == 0) fail("crossed bit not exercised both ways");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
