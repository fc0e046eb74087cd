// Crossbar and L2 slices testbench

module tb_l2sys;

  parameter NUM_CORES = 8;
  parameter NUM_SLICES = 4;

  `include "pst_defs.vh"

  localparam NUM_TLBS = 2 * NUM_CORES;
  localparam NUM_MQ = 8;
  localparam NUM_PAGES = 64;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg [NUM_TLBS-1:0] l1_mreq_valid;
  wire [NUM_TLBS-1:0] l1_mreq_ready;
  reg [NUM_TLBS*MREQ_W-1:0] l1_mreq;
  wire [NUM_TLBS-1:0] notice_valid;
  wire [NUM_TLBS*MQ_ID_W-1:0] notice_mqid;
  wire [NUM_TLBS-1:0] fill_valid;
  wire [NUM_TLBS*MQ_ID_W-1:0] fill_mqid;
  wire [NUM_TLBS*RREC_W-1:0] fill_rec;
  wire [NUM_SLICES-1:0] sreq_valid;
  wire [NUM_SLICES*SREQ_W-1:0] sreq;
  wire [NUM_SLICES-1:0] ret_credit;
  wire xbar_old_fill;
  wire [NUM_SLICES-1:0] sreq_credit;
  wire [NUM_SLICES-1:0] ret_pre_valid;
  wire [NUM_SLICES*TLB_ID_W-1:0] ret_pre_dest;
  wire [NUM_SLICES*MQ_ID_W-1:0] ret_pre_mqid;
  wire [NUM_SLICES-1:0] ret_valid;
  wire [NUM_SLICES*TLB_ID_W-1:0] ret_dest;
  wire [NUM_SLICES*MQ_ID_W-1:0] ret_mqid;
  wire [NUM_SLICES*RREC_W-1:0] ret_rec;
  wire [NUM_SLICES-1:0] wreq_valid;
  reg [NUM_SLICES-1:0] wreq_ready;
  wire [NUM_SLICES*WREQ_W-1:0] wreq;
  reg [NUM_SLICES-1:0] wrsp_valid;
  reg [MSHR_ID_W-1:0] wrsp_mshr;
  reg [RREC_W-1:0] wrsp_rec;
  wire [NUM_SLICES-1:0] inv_ack;
  wire [NUM_SLICES-1:0] slice_old_fill;
  wire [NUM_SLICES-1:0] ras_valid;
  wire [NUM_SLICES*RASE_W-1:0] ras_event;

  pst_xbar #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) u_xbar (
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
      .sdn_epoch(3'd0),
      .sdn_bc_valid(1'b0),
      .old_fill(xbar_old_fill)
  );

  genvar g;
  generate
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_slice
      pst_l2slice #(
          .NUM_CORES(NUM_CORES)
      ) u_l2slice (
          .clk(clk),
          .rst_n(rst_n),
          .slice_id(SLICE_ID_W'(g)),
          .sreq_valid(sreq_valid[g]),
          .sreq(sreq[g*SREQ_W+:SREQ_W]),
          .sreq_credit(sreq_credit[g]),
          .ret_pre_valid(ret_pre_valid[g]),
          .ret_pre_dest(ret_pre_dest[g*TLB_ID_W+:TLB_ID_W]),
          .ret_pre_mqid(ret_pre_mqid[g*MQ_ID_W+:MQ_ID_W]),
          .ret_valid(ret_valid[g]),
          .ret_dest(ret_dest[g*TLB_ID_W+:TLB_ID_W]),
          .ret_mqid(ret_mqid[g*MQ_ID_W+:MQ_ID_W]),
          .ret_rec(ret_rec[g*RREC_W+:RREC_W]),
          .ret_credit(ret_credit[g]),
          .wreq_valid(wreq_valid[g]),
          .wreq_ready(wreq_ready[g]),
          .wreq(wreq[g*WREQ_W+:WREQ_W]),
          .wrsp_valid(wrsp_valid[g]),
          .wrsp_mshr(wrsp_mshr),
          .wrsp_rec(wrsp_rec),
          .sdn_bc_valid(1'b0),
          .sdn_bc_desc({INVD_W{1'b0}}),
          .sdn_bc_epoch(3'd0),
          .sdn_bc_first(1'b0),
          .sdn_bc_last(1'b0),
          .sdn_bc_single(1'b0),
          .inv_ack(inv_ack[g]),
          .old_fill(slice_old_fill[g]),
          .csr_scrub_en(1'b1),
          .csr_scrub_interval(16'd64),
          .ras_valid(ras_valid[g]),
          .ras_event(ras_event[g*RASE_W+:RASE_W]),
          .ras_count(),
          .l1_orphan({(2 * NUM_CORES * MQ_ENTRIES) {1'b0}}),
          .wcancel()
      );
    end
  endgenerate

  // Reference translation of a page
  function automatic bit [35:0] ref_ppn(bit [35:0] vpn);
    return {vpn[17:0], vpn[17:0]} ^ 36'h5a5a5a5a5;
  endfunction

  int cycle = 0;
  int errors = 0;
  int seed;
  string test_name;
  bit in_reset = 1;

  task automatic fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    errors++;
    if (errors > 10) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  bit busy[NUM_TLBS][NUM_MQ];
  bit [35:0] req_vpn[NUM_TLBS][NUM_MQ];
  int taken_at[NUM_TLBS][NUM_MQ];
  bit hold[NUM_TLBS];
  int hold_mq[NUM_TLBS];
  bit notice_due[NUM_TLBS];
  int notice_mq[NUM_TLBS];

  typedef struct {
    int slice;
    int mshr;
    bit [35:0] vpn;
    int due;
  } walk_t;
  walk_t walk_q[$];

  int p_req = 30;
  int n_req = 0;
  int n_fill = 0;
  int n_walks = 0;
  int min_lat = 1000;
  int lat_hist[32];

  always @(posedge clk) tick();

  task automatic tick();
    cycle++;
    wrsp_valid <= '0;
    for (int s = 0; s < NUM_SLICES; s++) wreq_ready[s] <= ($urandom % 4) != 0;
    if (in_reset) return;

    // Fills at each TLB
    for (int t = 0; t < NUM_TLBS; t++) begin
      if (fill_valid[t]) begin
        int q;
        bit [RREC_W-1:0] r;
        int lat;
        q = fill_mqid[t*MQ_ID_W+:MQ_ID_W];
        r = fill_rec[t*RREC_W+:RREC_W];
        if (!notice_due[t] || notice_mq[t] != q) fail("fill without its notice");
        if (!busy[t][q]) fail("fill for an idle miss-queue ID");
        else if (r[RREC_STATUS_LSB+:STATUS_W] != STATUS_OK || r[RREC_PPN_LSB+:PN_W] != ref_ppn(
                req_vpn[t][q]
            ))
          fail($sformatf("wrong fill for TLB %0d ID %0d", t, q));
        // Cycles from the miss leaving the L1 to the fill
        lat = cycle - taken_at[t][q];
        if (lat < min_lat) min_lat = lat;
        if (lat < 32) lat_hist[lat]++;
        busy[t][q] = 0;
        n_fill++;
      end else if (notice_due[t]) fail("notice without a fill");
      notice_due[t] = notice_valid[t];
      notice_mq[t]  = notice_mqid[t*MQ_ID_W+:MQ_ID_W];
    end

    // Walker, one answer per cycle
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (wreq_valid[s] && wreq_ready[s]) begin
        walk_t w;
        w.slice = s;
        w.mshr  = wreq[s*WREQ_W+MREQ_MQID_LSB+:MQ_ID_W];
        w.vpn   = wreq[s*WREQ_W+MREQ_VPN_LSB+:PN_W];
        w.due   = cycle + 10 + $urandom % 30;
        walk_q.push_back(w);
        n_walks++;
      end
    end
    for (int i = 0; i < walk_q.size(); i++) begin
      if (walk_q[i].due <= cycle) begin
        bit [RREC_W-1:0] r = '0;
        r[RREC_STATUS_LSB+:STATUS_W] = STATUS_OK;
        r[RREC_PPN_LSB+:PN_W] = ref_ppn(walk_q[i].vpn);
        r[RREC_PERM_LSB+:PERM_W] = 4'b1111;
        r[RREC_DIRTY_LSB] = 1'b1;
        wrsp_valid[walk_q[i].slice] <= 1'b1;
        wrsp_mshr <= MSHR_ID_W'(walk_q[i].mshr);
        wrsp_rec <= r;
        walk_q.delete(i);
        break;
      end
    end

    // Misses leave the L1s
    for (int t = 0; t < NUM_TLBS; t++) begin
      if (l1_mreq_valid[t] && l1_mreq_ready[t]) begin
        hold[t] = 0;
        taken_at[t][hold_mq[t]] = cycle;
        n_req++;
      end
      if (!hold[t] && ($urandom % 100) < p_req) begin
        int q = $urandom % NUM_MQ;
        if (!busy[t][q]) begin
          bit [MREQ_W-1:0] m = '0;
          bit [35:0] v = 36'(($urandom % NUM_PAGES) * 37);
          m[MREQ_MQID_LSB+:MQ_ID_W] = MQ_ID_W'(q);
          m[MREQ_VPN_LSB+:PN_W] = v;
          m[MREQ_ACC_LSB+:ACC_W] = ACC_LOAD;
          m[MREQ_CORE_LSB+:CORE_W] = CORE_W'(t / 2);
          m[MREQ_CTX_LSB+CTX_MODE_LSB+:MODE_W] = MODE_HOST;
          busy[t][q] = 1;
          req_vpn[t][q] = v;
          hold[t] = 1;
          hold_mq[t] = q;
          l1_mreq[t*MREQ_W+:MREQ_W] <= m;
        end
      end
      l1_mreq_valid[t] <= hold[t];
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("tb_l2sys: test %s seed %0d, %0d cores, %0d slices", test_name, seed, NUM_CORES,
             NUM_SLICES);
    if (test_name != "random" && test_name != "light") fail($sformatf("unknown test %s", test_name));
    if (test_name == "light") p_req = 1;
    l1_mreq_valid = '0;
    l1_mreq = '0;
    wreq_ready = '0;
    wrsp_valid = '0;
    wrsp_mshr = '0;
    wrsp_rec = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    in_reset = 0;
    for (int k = 0; k < 4; k++) begin
      repeat (5000) @(posedge clk);
      $display("[%0d] %0d misses, %0d fills, %0d walks", cycle, n_req, n_fill, n_walks);
    end
    p_req = 0;
    repeat (3000) @(posedge clk);
    for (int t = 0; t < NUM_TLBS; t++)
    for (int q = 0; q < NUM_MQ; q++)
    if (busy[t][q]) fail($sformatf("miss %0d/%0d never filled", t, q));
    $display("summary: %0d misses, %0d fills, %0d walks", n_req, n_fill, n_walks);
    $display("PERF l2sys_hit_miss_to_fill_cycles %0d", min_lat);
    // Taken at the end of cycle 2, filled in cycle 8
    if (min_lat != 6) fail($sformatf("L2 hit fill took %0d cycles from the miss request", min_lat));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
