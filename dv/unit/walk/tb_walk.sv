// Walker unit testbench

module tb_walk;
  import walk_tb_pkg::*;

  parameter NUM_SLICES = 4;
  parameter NUM_WALKERS = 8;

  `include "pst_defs.vh"
  `include "pst_inv_match.vh"

  localparam NMSHR = 8;
  localparam int TimeoutEnd = 8 * NUM_WALKERS + 32;

  logic clk = 0;
  logic rst_n;
  always #5 clk = !clk;

  // Walker ports
  logic [NUM_SLICES-1:0] wreq_valid;
  logic [NUM_SLICES-1:0] wreq_ready;
  logic [NUM_SLICES*WREQ_W-1:0] wreq;
  logic [NUM_SLICES-1:0] wrsp_valid;
  logic [MSHR_ID_W-1:0] wrsp_mshr;
  logic [RREC_W-1:0] wrsp_rec;
  logic [NUM_SLICES*MSHR_SLOTS-1:0] wcancel;
  logic walk_cancel_count;
  logic s1_lk_valid;
  logic [S1K_W-1:0] s1_lk_key;
  logic [S1R_W_TOTAL-1:0] s1_rsp;
  logic s2_lk_valid;
  logic [VMID_W-1:0] s2_lk_vmid;
  logic [PN_W-1:0] s2_lk_ipa;
  logic [S2R_W_TOTAL-1:0] s2_rsp;
  logic s1_fill_valid;
  logic [S1F_W-1:0] s1_fill;
  logic [EPOCH_W-1:0] s1_fill_epoch;
  logic s2wc_fill_valid;
  logic [S2F_W-1:0] s2wc_fill;
  logic [EPOCH_W-1:0] s2wc_fill_epoch;
  logic ntlb_fill_valid;
  logic [NTF_W-1:0] ntlb_fill;
  logic [EPOCH_W-1:0] ntlb_fill_epoch;
  logic rd_valid;
  logic rd_ready;
  logic [WCTX_W-1:0] rd_ctx;
  logic [PA_W-1:0] rd_addr;
  logic rd_rsp_valid;
  logic [WCTX_W-1:0] rd_rsp_ctx;
  logic [DESC_W-1:0] rd_rsp_data;
  logic rd_rsp_poison;
  logic cancel_valid;
  logic [WCTX_W-1:0] cancel_ctx;
  logic ad_valid;
  logic ad_ready;
  logic [WCTX_W-1:0] ad_ctx;
  logic [PA_W-1:0] ad_addr;
  logic [DESC_W-1:0] ad_expect;
  logic [DESC_W-1:0] ad_set;
  logic ad_host;
  logic ad_rsp_valid;
  logic [WCTX_W-1:0] ad_rsp_ctx;
  logic [AD_ST_W-1:0] ad_rsp_status;
  logic [NUM_WALKERS-1:0] stale;
  logic bc_valid = 0;
  logic [INVD_W-1:0] bc_desc = 0;
  logic [EPOCH_W-1:0] bc_epoch = 0;
  logic bc_first = 0;
  logic bc_last = 0;
  logic bc_single = 0;
  logic inv_ack;
  logic pwc_inv_ack;
  logic old_fill;
  logic [CSR_TIMEOUT_W-1:0] csr_walk_timeout = 20'd65536;
  logic [CSR_RETRY_W-1:0] csr_retry_limit = 8'd16;
  logic ras_valid;
  logic [RASE_W-1:0] ras_event;
  logic pwc_ras_valid;
  logic [RASE_W-1:0] pwc_ras_event;

  // Update engine to memory port
  logic xrd_valid, xrd_ready, xrd_rsp_valid, xwr_valid, xwr_ready, xwr_rsp_valid, xrel_valid;
  logic [WCTX_W-1:0] xrd_ctx, xrd_rsp_ctx, xwr_ctx, xwr_rsp_ctx, xrel_ctx;
  logic [PA_W-1:0] xrd_addr, xwr_addr;
  logic [DESC_W-1:0] xrd_rsp_data, xwr_data;
  logic [1:0] xrd_rsp_resp, xwr_rsp_resp;

  // Back-pressure between the walker and its read and update peers
  logic port_rd_valid, port_rd_ready, port_ad_valid, port_ad_ready;
  logic rd_hold = 0;
  logic ad_hold = 0;
  int   rd_stall_pct = 0;
  int   ad_stall_pct = 0;
  bit   rd_block = 0;
  bit   ad_block = 0;

  assign port_rd_valid = rd_valid && !rd_hold;
  assign rd_ready = port_rd_ready && !rd_hold;
  assign port_ad_valid = ad_valid && !ad_hold;
  assign ad_ready = port_ad_ready && !ad_hold;

  // Change a hold only between transfers, so that no peer sees its valid withdrawn.
  // Draw no random number while no stall is asked for, to keep the other tests' sequences.
  always @(posedge clk) begin
    if (!(port_rd_valid && !port_rd_ready)) begin
      if (rd_stall_pct > 0) rd_hold <= rd_block || ($urandom_range(0, 99) < rd_stall_pct);
      else rd_hold <= rd_block;
    end
    if (!(port_ad_valid && !port_ad_ready)) begin
      if (ad_stall_pct > 0) ad_hold <= ad_block || ($urandom_range(0, 99) < ad_stall_pct);
      else ad_hold <= ad_block;
    end
  end

  // AXI
  logic [3:0] arid, rid, awid, bid;
  logic [47:0] araddr, awaddr;
  logic [7:0] arlen, awlen;
  logic [2:0] arsize, awsize, arprot, awprot;
  logic [1:0] arburst, awburst, rresp, bresp;
  logic [3:0] arcache, awcache;
  logic arlock, arvalid, arready, rlast, rvalid, rready;
  logic awlock, awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic [127:0] rdata, wdata;
  logic [15:0] wstrb;

  pst_walk #(
      .NUM_SLICES (NUM_SLICES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .wreq_valid(wreq_valid),
      .wreq_ready(wreq_ready),
      .wreq(wreq),
      .wrsp_valid(wrsp_valid),
      .wrsp_mshr(wrsp_mshr),
      .wrsp_rec(wrsp_rec),
      .wcancel(wcancel),
      .cancel_count(walk_cancel_count),
      .s1_lk_valid(s1_lk_valid),
      .s1_lk_key(s1_lk_key),
      .s1_rsp(s1_rsp),
      .s2_lk_valid(s2_lk_valid),
      .s2_lk_vmid(s2_lk_vmid),
      .s2_lk_ipa(s2_lk_ipa),
      .s2_rsp(s2_rsp),
      .s1_fill_valid(s1_fill_valid),
      .s1_fill(s1_fill),
      .s1_fill_epoch(s1_fill_epoch),
      .s2wc_fill_valid(s2wc_fill_valid),
      .s2wc_fill(s2wc_fill),
      .s2wc_fill_epoch(s2wc_fill_epoch),
      .ntlb_fill_valid(ntlb_fill_valid),
      .ntlb_fill(ntlb_fill),
      .ntlb_fill_epoch(ntlb_fill_epoch),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_ctx(rd_ctx),
      .rd_addr(rd_addr),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ctx(rd_rsp_ctx),
      .rd_rsp_data(rd_rsp_data),
      .rd_rsp_poison(rd_rsp_poison),
      .cancel_valid(cancel_valid),
      .cancel_ctx(cancel_ctx),
      .ad_valid(ad_valid),
      .ad_ready(ad_ready),
      .ad_ctx(ad_ctx),
      .ad_addr(ad_addr),
      .ad_expect(ad_expect),
      .ad_set(ad_set),
      .ad_host(ad_host),
      .ad_rsp_valid(ad_rsp_valid),
      .ad_rsp_ctx(ad_rsp_ctx),
      .ad_rsp_status(ad_rsp_status),
      .stale(stale),
      .sdn_bc_valid(bc_valid),
      .sdn_bc_desc(bc_desc),
      .sdn_bc_epoch(bc_epoch),
      .sdn_bc_first(bc_first),
      .sdn_bc_last(bc_last),
      .sdn_bc_single(bc_single),
      .inv_ack(inv_ack),
      .old_fill(old_fill),
      .csr_walk_timeout(csr_walk_timeout),
      .ras_valid(ras_valid),
      .ras_event(ras_event)
  );

  pst_pwc u_pwc (
      .clk(clk),
      .rst_n(rst_n),
      .s1_lk_valid(s1_lk_valid),
      .s1_lk_key(s1_lk_key),
      .s1_rsp(s1_rsp),
      .s2_lk_valid(s2_lk_valid),
      .s2_lk_vmid(s2_lk_vmid),
      .s2_lk_ipa(s2_lk_ipa),
      .s2_rsp(s2_rsp),
      .s1_fill_valid(s1_fill_valid),
      .s1_fill(s1_fill),
      .s1_fill_epoch(s1_fill_epoch),
      .s2wc_fill_valid(s2wc_fill_valid),
      .s2wc_fill(s2wc_fill),
      .s2wc_fill_epoch(s2wc_fill_epoch),
      .ntlb_fill_valid(ntlb_fill_valid),
      .ntlb_fill(ntlb_fill),
      .ntlb_fill_epoch(ntlb_fill_epoch),
      .sdn_bc_valid(bc_valid),
      .sdn_bc_desc(bc_desc),
      .sdn_bc_epoch(bc_epoch),
      .sdn_bc_first(bc_first),
      .sdn_bc_last(bc_last),
      .sdn_bc_single(bc_single),
      .inv_ack(pwc_inv_ack),
      .ras_valid(pwc_ras_valid),
      .ras_event(pwc_ras_event)
  );

  pst_adupd #(
      .NUM_WALKERS(NUM_WALKERS)
  ) u_adupd (
      .clk(clk),
      .rst_n(rst_n),
      .walk_valid(port_ad_valid),
      .walk_ready(port_ad_ready),
      .walk_ctx(ad_ctx),
      .walk_addr(ad_addr),
      .walk_expect(ad_expect),
      .walk_set(ad_set),
      .walk_host(ad_host),
      .rsp_valid(ad_rsp_valid),
      .rsp_ctx(ad_rsp_ctx),
      .rsp_status(ad_rsp_status),
      .walk_stale(stale),
      .cancel_valid(cancel_valid),
      .cancel_ctx(cancel_ctx),
      .csr_retry_limit(csr_retry_limit),
      .xrd_valid(xrd_valid),
      .xrd_ready(xrd_ready),
      .xrd_ctx(xrd_ctx),
      .xrd_addr(xrd_addr),
      .xrd_rsp_valid(xrd_rsp_valid),
      .xrd_rsp_ctx(xrd_rsp_ctx),
      .xrd_rsp_data(xrd_rsp_data),
      .xrd_rsp_resp(xrd_rsp_resp),
      .xwr_valid(xwr_valid),
      .xwr_ready(xwr_ready),
      .xwr_ctx(xwr_ctx),
      .xwr_addr(xwr_addr),
      .xwr_data(xwr_data),
      .xwr_rsp_valid(xwr_rsp_valid),
      .xwr_rsp_ctx(xwr_rsp_ctx),
      .xwr_rsp_resp(xwr_rsp_resp),
      .xrel_valid(xrel_valid),
      .xrel_ctx(xrel_ctx)
  );

  pst_axi u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(port_rd_valid),
      .rd_ready(port_rd_ready),
      .rd_ctx(rd_ctx),
      .rd_addr(rd_addr),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ctx(rd_rsp_ctx),
      .rd_rsp_data(rd_rsp_data),
      .rd_rsp_poison(rd_rsp_poison),
      .cancel_valid(cancel_valid),
      .cancel_ctx(cancel_ctx),
      .xrd_valid(xrd_valid),
      .xrd_ready(xrd_ready),
      .xrd_ctx(xrd_ctx),
      .xrd_addr(xrd_addr),
      .xrd_rsp_valid(xrd_rsp_valid),
      .xrd_rsp_ctx(xrd_rsp_ctx),
      .xrd_rsp_data(xrd_rsp_data),
      .xrd_rsp_resp(xrd_rsp_resp),
      .xwr_valid(xwr_valid),
      .xwr_ready(xwr_ready),
      .xwr_ctx(xwr_ctx),
      .xwr_addr(xwr_addr),
      .xwr_data(xwr_data),
      .xwr_rsp_valid(xwr_rsp_valid),
      .xwr_rsp_ctx(xwr_rsp_ctx),
      .xwr_rsp_resp(xwr_rsp_resp),
      .xrel_valid(xrel_valid),
      .xrel_ctx(xrel_ctx),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock(arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock(awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot(awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready)
  );

  pst_tb_axi_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arlock(arlock),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awlock(awlock),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready)
  );

  // Test state
  int errors = 0;
  longint cycle = 0;
  longint watchdog = 2000000;
  string test_name = "modes";
  int seed = 1;

  typedef struct {
    int mode;
    bit [15:0] vmid;
    bit [11:0] tagid;
    bit [35:0] s1root;
    bit [35:0] s2root;
  } ctx_t;

  typedef struct {
    ctx_t ctx;
    bit [35:0] vpn;
    int acc;
    bit user;
    bit [2:0] core;
    int expect_err;
    bit mark;
    ref_t at_issue;
    longint issued;
    longint started;
  } req_t;

  req_t pend[NUM_SLICES][NMSHR];
  bit pend_v[NUM_SLICES][NMSHR];
  req_t slice_q[NUM_SLICES][$];
  int mshr_q[NUM_SLICES][$];
  int completed = 0;
  int ok_count = 0;
  int fault_count = 0;
  int error_count = 0;
  bit [RREC_W-1:0] last_rec;
  int ras_count = 0;
  bit [RASE_W-1:0] last_ras;
  int cancel_count = 0;
  int ack_count = 0;
  int batch_count = 0;
  bit [EPOCH_W-1:0] tb_epoch = 0;
  bit [EPOCH_W-1:0] tb_epoch_prev = 0;
  bit check_updates = 1;

  // Cancel bits of the slices' MSHRs
  typedef enum int {
    CX_NONE,
    CX_NOW,
    CX_PHASE,
    CX_RD_HELD,
    CX_RD_OUT,
    CX_AD_HELD,
    CX_AD_READ,
    CX_AD_WRITE,
    CX_DONE_STALE,
    CX_EXPIRED,
    CX_RESULT,
    CX_AFTER
  } cx_kind_t;

  cx_kind_t cx_kind[NUM_SLICES][NMSHR];
  int cx_phase[NUM_SLICES][NMSHR];
  int cx_want[NUM_SLICES][NMSHR];
  bit cx_held[NUM_SLICES][NMSHR];
  bit cx_rose[NUM_SLICES][NMSHR];
  bit cx_after[NUM_SLICES][NMSHR];
  bit cx_release[NUM_SLICES][NMSHR];
  longint cx_rise[NUM_SLICES][NMSHR];
  int issue_slice = 0;
  int issue_mshr = 0;
  int cx_results = 0;
  int cx_lat_n = 0;
  longint cx_lat_max = 0;

  function automatic bit cx_busy(int s, int m);
    return cx_held[s][m] || cx_kind[s][m] != CX_NONE || cx_release[s][m];
  endfunction

  function automatic void fail(string msg);
    $display("ERROR @%0d: %s", cycle, msg);
    errors++;
  endfunction

  // Pack a walk request
  function automatic bit [WREQ_W-1:0] pack_req(req_t r, int mshr);
    bit [WREQ_W-1:0] w = '0;
    w[MREQ_MQID_LSB+:MQ_ID_W] = mshr[MQ_ID_W-1:0];
    w[MREQ_VPN_LSB+:PN_W] = r.vpn;
    w[MREQ_ACC_LSB+:ACC_W] = r.acc[ACC_W-1:0];
    w[MREQ_USER_LSB] = r.user;
    w[MREQ_CORE_LSB+:CORE_W] = r.core;
    w[MREQ_CTX_LSB+CTX_MODE_LSB+:MODE_W] = r.ctx.mode[MODE_W-1:0];
    w[MREQ_CTX_LSB+CTX_VMID_LSB+:VMID_W] = r.ctx.vmid;
    w[MREQ_CTX_LSB+CTX_TAGID_LSB+:TAGID_W] = r.ctx.tagid;
    w[MREQ_CTX_LSB+CTX_S1ROOT_LSB+:PN_W] = r.ctx.s1root;
    w[MREQ_CTX_LSB+CTX_S2ROOT_LSB+:PN_W] = r.ctx.s2root;
    w[MREQ_MARK_LSB] = r.mark;
    return w;
  endfunction

  // Queue a walk on a slice with a free MSHR ID
  task automatic issue(ctx_t c, bit [35:0] vpn, int acc, bit user, int slice = -1,
                       int expect_err = 0, bit mark = 0);
    req_t r;
    int   s;
    int   m;
    r.ctx = c;
    r.vpn = vpn;
    r.acc = acc;
    r.user = user;
    r.core = 3'($urandom_range(0, 7));
    r.expect_err = expect_err;
    r.mark = mark;
    r.at_issue = ref_walk(c.mode, c.s1root, c.s2root, vpn, acc, user);
    forever begin
      s = (slice < 0) ? $urandom_range(0, NUM_SLICES - 1) : slice;
      m = -1;
      for (int i = 0; i < NMSHR; i++) if (!pend_v[s][i] && !cx_busy(s, i) && m < 0) m = i;
      if (m >= 0) break;
      @(posedge clk);
    end
    pend_v[s][m] = 1;
    issue_slice = s;
    issue_mshr = m;
    r.issued = cycle;
    pend[s][m] = r;
    slice_q[s].push_back(r);
    mshr_q[s].push_back(m);
  endtask

  function automatic int outstanding();
    int n = 0;
    for (int s = 0; s < NUM_SLICES; s++) for (int m = 0; m < NMSHR; m++) n += pend_v[s][m];
    return n;
  endfunction

  task automatic drain(int limit = 200000);
    longint start = cycle;
    while (outstanding() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("walks still outstanding after %0d cycles: %0d", limit, outstanding()));
        return;
      end
    end
    repeat (8) @(posedge clk);
  endtask

  // Drive the slice request ports
  always @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (wreq_valid[s] && wreq_ready[s]) begin
        pend[s][mshr_q[s][0]].started = cycle;
        void'(slice_q[s].pop_front());
        void'(mshr_q[s].pop_front());
      end
      wreq_valid[s] <= (slice_q[s].size() > 0) && rst_n;
      if (slice_q[s].size() > 0) wreq[s*WREQ_W+:WREQ_W] <= pack_req(slice_q[s][0], mshr_q[s][0]);
    end
  end

  // Record of the last broadcast seen by the result monitor
  longint last_bc_seen = -1;

  // Descriptor of the previous cycle, whose match holds back the result register
  logic bc_valid_q = 0;
  logic [INVD_W-1:0] bc_desc_q = 0;
  int held_checks = 0;

  always @(posedge clk) begin
    bc_valid_q <= rst_n && bc_valid;
    bc_desc_q  <= bc_desc;
  end

  function automatic bit rec_eq(bit [RREC_W-1:0] rec, ref_t e);
    if (rec[RREC_STATUS_LSB+:STATUS_W] != e.status) return 0;
    if (e.status == STATUS_FAULT)
      return rec[RREC_FSTAGE_LSB] == e.fstage && rec[RREC_FLEVEL_LSB+:2] == e.flevel &&
          rec[RREC_FCAUSE_LSB+:CAUSE_W] == e.cause && rec[RREC_FTABLE_LSB] == e.ftable &&
          rec[RREC_FIPA_LSB+:PA_W] == e.fipa;
    return rec[RREC_SIZE_LSB+:SIZE_W] == e.size && rec[RREC_GSIZE_LSB+:SIZE_W] == e.gsize &&
        rec[RREC_GLOBAL_LSB] == e.is_global && rec[RREC_PPN_LSB+:PN_W] == e.ppn &&
        rec[RREC_PERM_LSB+:PERM_W] == e.perm && rec[RREC_MT_LSB+:MT_W] == e.mt;
  endfunction

  // Compare a result with the reference walk
  function automatic void check_rsp(int s, int m, bit [RREC_W-1:0] rec);
    req_t r = pend[s][m];
    ref_t e = ref_walk(r.ctx.mode, r.ctx.s1root, r.ctx.s2root, r.vpn, r.acc, r.user);
    bit [1:0] st = rec[RREC_STATUS_LSB+:STATUS_W];
    string id = $sformatf(
        "slice %0d mshr %0d mode %0d vpn %h acc %0d user %0d",
        s,
        m,
        r.ctx.mode,
        r.vpn,
        r.acc,
        r.user
    );
    // A result sent before any broadcast since its request may still show
    // the tables as they were when it was issued.
    if (last_bc_seen < r.issued && !rec_eq(rec, e) && rec_eq(rec, r.at_issue)) e = r.at_issue;
    // A result leaves one cycle after its grant, so a descriptor that stales the
    // walk in the grant cycle must have kept every result but an error back
    if (bc_valid_q && st != STATUS_ERROR && st != STATUS_CANCELLED) begin
      held_checks++;
      if (pst_inv_stales_walk(bc_desc_q, r.ctx.mode[MODE_W-1:0], r.ctx.vmid, r.ctx.tagid, r.vpn))
        fail($sformatf("%s: result left after a descriptor that stales its walk", id));
    end
    if (rec[RREC_EPOCH_LSB+:EPOCH_W] != tb_epoch_prev)
      fail($sformatf("%s: epoch %0d, expected %0d", id, rec[RREC_EPOCH_LSB+:EPOCH_W], tb_epoch_prev
           ));
    // A cancel may cross the result only where the test allows it
    if (st == STATUS_CANCELLED) begin
      if (!cx_rose[s][m]) fail($sformatf("%s: cancelled without a cancel", id));
      else if (cx_want[s][m] == 0) fail($sformatf("%s: cancelled, expected its result", id));
      if ((rec & ~(RREC_W'((1 << EPOCH_W) - 1) << RREC_EPOCH_LSB)) != RREC_W'(STATUS_CANCELLED))
        fail($sformatf("%s: cancelled result with other fields set", id));
      if (cycle - cx_rise[s][m] > cx_lat_max) cx_lat_max = cycle - cx_rise[s][m];
      cx_lat_n++;
      return;
    end
    if (cx_want[s][m] == 1) fail($sformatf("%s: status %0d, expected cancelled", id, st));

    // An expired walk ends within the specification's bound of its start
    if (r.expect_err == CAUSE_TIMEOUT && csr_walk_timeout != 0 &&
        cycle - r.started > longint'(csr_walk_timeout) + TimeoutEnd)
      fail($sformatf(
           "%s: timed out %0d cycles after its start, limit %0d",
           id,
           cycle - r.started,
           csr_walk_timeout
           ));
    if (r.expect_err != 0) begin
      if (st != STATUS_ERROR || rec[RREC_FCAUSE_LSB+:CAUSE_W] != r.expect_err[3:0])
        fail($sformatf(
             "%s: status %0d cause %0d, expected error cause %0d",
             id,
             st,
             rec[RREC_FCAUSE_LSB+:CAUSE_W],
             r.expect_err
             ));
      if (rec[RREC_FSTAGE_LSB] || rec[RREC_FLEVEL_LSB+:2] != 0 || rec[RREC_FIPA_LSB+:PA_W] != 0)
        fail($sformatf("%s: error record carries stage, level or IPA", id));
      return;
    end
    if (st != e.status) begin
      fail($sformatf(
           "%s: status %0d, expected %0d (cause %0d, expected cause %0d)",
           id,
           st,
           e.status,
           rec[RREC_FCAUSE_LSB+:CAUSE_W],
           e.cause
           ));
      return;
    end
    if (st == STATUS_FAULT) begin
      if (rec[RREC_FSTAGE_LSB] != e.fstage || rec[RREC_FLEVEL_LSB+:2] != e.flevel ||
          rec[RREC_FCAUSE_LSB+:CAUSE_W] != e.cause || rec[RREC_FTABLE_LSB] != e.ftable ||
          rec[RREC_FIPA_LSB+:PA_W] != e.fipa)
        fail($sformatf(
             "%s: fault stage %0d level %0d cause %0d table %0d ipa %h, expected %0d %0d %0d %0d %h",
             id,
             rec[RREC_FSTAGE_LSB],
             rec[RREC_FLEVEL_LSB+:2],
             rec[RREC_FCAUSE_LSB+:CAUSE_W],
             rec[RREC_FTABLE_LSB],
             rec[RREC_FIPA_LSB+:PA_W],
             e.fstage,
             e.flevel,
             e.cause,
             e.ftable,
             e.fipa
             ));
    end else if (st == STATUS_OK) begin
      bit dirty_ok = (rec[RREC_DIRTY_LSB] == e.dirty) ||
          (r.acc != 2 && rec[RREC_DIRTY_LSB] == r.at_issue.dirty);
      if (rec[RREC_SIZE_LSB+:SIZE_W] != e.size || rec[RREC_GSIZE_LSB+:SIZE_W] != e.gsize ||
          rec[RREC_GLOBAL_LSB] != e.is_global || rec[RREC_PPN_LSB+:PN_W] != e.ppn ||
          rec[RREC_PERM_LSB+:PERM_W] != e.perm || rec[RREC_MT_LSB+:MT_W] != e.mt || !dirty_ok)
        fail($sformatf(
             "%s: size %0d gsize %0d g %0d ppn %h perm %h mt %0d d %0d, expected %0d %0d %0d %h %h %0d %0d",
             id,
             rec[RREC_SIZE_LSB+:SIZE_W],
             rec[RREC_GSIZE_LSB+:SIZE_W],
             rec[RREC_GLOBAL_LSB],
             rec[RREC_PPN_LSB+:PN_W],
             rec[RREC_PERM_LSB+:PERM_W],
             rec[RREC_MT_LSB+:MT_W],
             rec[RREC_DIRTY_LSB],
             e.size,
             e.gsize,
             e.is_global,
             e.ppn,
             e.perm,
             e.mt,
             e.dirty
             ));
      if (rec[RREC_FCAUSE_LSB+:CAUSE_W] != 0 || rec[RREC_FIPA_LSB+:PA_W] != 0)
        fail($sformatf("%s: translation carries fault fields", id));
      if (check_updates) begin
        for (int u = 0; u < r.at_issue.nupd; u++) begin
          if ((mrd(r.at_issue.upd_addr[u]) & r.at_issue.upd_bit[u]) == 0)
            fail($sformatf(
                 "%s: bit %h of descriptor %h not set",
                 id,
                 r.at_issue.upd_bit[u],
                 r.at_issue.upd_addr[u]
                 ));
        end
      end
    end
  endfunction

  // Take results
  always @(posedge clk) begin
    if (rst_n) begin
      tb_epoch_prev <= tb_epoch;
      if (bc_valid && bc_last) tb_epoch <= bc_epoch;
      if (inv_ack) ack_count++;
      if (cancel_valid) cancel_count++;
      if (ras_valid) begin
        ras_count++;
        last_ras = ras_event;
      end
      if ($countones(wrsp_valid) > 1) fail("more than one result in a cycle");
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (wrsp_valid[s]) begin
          automatic int m = wrsp_mshr;
          if (!pend_v[s][m]) begin
            fail($sformatf("result for idle slice %0d mshr %0d", s, m));
          end else begin
            check_rsp(s, m, wrsp_rec);
            pend_v[s][m] = 0;
            completed++;
            last_rec = wrsp_rec;
            case (wrsp_rec[RREC_STATUS_LSB+:STATUS_W])
              STATUS_OK: ok_count++;
              STATUS_FAULT: fault_count++;
              STATUS_CANCELLED: cx_results++;
              default: error_count++;
            endcase
          end
        end
      end
      if (bc_valid && bc_first) last_bc_seen = cycle;
    end
  end

  // Answer-only flag of every result
  // A request is answer-only when it arrives marked or when a marking
  // descriptor is broadcast in its acceptance cycle or later, before the cycle
  // in which its result leaves.
  bit ao_busy[NUM_SLICES][NMSHR];
  bit ao_want[NUM_SLICES][NMSHR];
  bit [WREQ_W-1:0] ao_req[NUM_SLICES][NMSHR];
  int ao_checked = 0;
  int ao_set_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLICES; s++) for (int m = 0; m < NMSHR; m++) ao_busy[s][m] = 0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (wrsp_valid[s] && ao_busy[s][wrsp_mshr] &&
            wrsp_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_CANCELLED) begin
          ao_busy[s][wrsp_mshr] = 0;
          if (wrsp_rec[RREC_AO_LSB]) fail("cancelled result with RREC_AO set");
        end else if (wrsp_valid[s] && ao_busy[s][wrsp_mshr]) begin
          automatic int m = wrsp_mshr;
          ao_busy[s][m] = 0;
          ao_checked++;
          if (wrsp_rec[RREC_AO_LSB]) ao_set_seen++;
          if (wrsp_rec[RREC_AO_LSB] != ao_want[s][m])
            fail($sformatf(
                 "slice %0d mshr %0d: result with RREC_AO %0d, expected %0d",
                 s,
                 m,
                 wrsp_rec[RREC_AO_LSB],
                 ao_want[s][m]
                 ));
        end
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (wreq_valid[s] && wreq_ready[s]) begin
          automatic bit [WREQ_W-1:0] w = wreq[s*WREQ_W+:WREQ_W];
          automatic int m = int'(w[MREQ_MQID_LSB+:MQ_ID_W]);
          ao_busy[s][m] = 1;
          ao_want[s][m] = w[MREQ_MARK_LSB];
          ao_req[s][m]  = w;
        end
      end
      if (bc_valid)
        for (int s = 0; s < NUM_SLICES; s++)
        for (int m = 0; m < NMSHR; m++)
        if (ao_busy[s][m] && pst_inv_marks(
                bc_desc,
                ao_req[s][m][MREQ_CTX_LSB+CTX_MODE_LSB+:MODE_W],
                ao_req[s][m][MREQ_CTX_LSB+CTX_VMID_LSB+:VMID_W],
                ao_req[s][m][MREQ_CTX_LSB+CTX_TAGID_LSB+:TAGID_W]
            ))
          ao_want[s][m] = 1;
    end
  end

  // Walk-cache fills, counted for the tests that run one walk at a time
  int s1wc_fill_count = 0;
  int s2wc_fill_count = 0;
  int ntlb_fill_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      s1wc_fill_count += s1_fill_valid;
      s2wc_fill_count += s2wc_fill_valid;
      ntlb_fill_count += ntlb_fill_valid;
    end
  end

  // Count cycles and stop a hung test
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("ERROR: cycle watchdog expired at %0d", cycle);
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  // Broadcast one batch of invalidation descriptors
  task automatic broadcast(bit [INVD_W-1:0] descs[$]);
    bit [EPOCH_W-1:0] e = tb_epoch + 1'b1;
    for (int i = 0; i < descs.size(); i++) begin
      bc_valid  <= 1;
      bc_desc   <= descs[i];
      bc_epoch  <= e;
      bc_first  <= (i == 0);
      bc_last   <= (i == descs.size() - 1);
      bc_single <= (descs.size() == 1);
      @(posedge clk);
    end
    bc_valid  <= 0;
    bc_first  <= 0;
    bc_last   <= 0;
    bc_single <= 0;
    batch_count++;
    @(posedge clk);
  endtask

  function automatic bit [INVD_W-1:0] inv_desc(int t, bit [35:0] page, bit [11:0] tagid,
                                               bit [15:0] vmid);
    bit [INVD_W-1:0] d = '0;
    d[INVD_TYPE_LSB+:INV_TYPE_W] = t[INV_TYPE_W-1:0];
    d[INVD_PAGE_LSB+:PN_W] = page;
    d[INVD_TAGID_LSB+:TAGID_W] = tagid;
    d[INVD_VMID_LSB+:VMID_W] = vmid;
    return d;
  endfunction

  // Start high so that the first reset is a falling edge
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  task automatic do_reset();
    rst_n <= 0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
  endtask

  // Memory snapshot for write checks
  bit [63:0] snap[bit [44:0]];

  function automatic int snap_diff();
    int n = 0;
    foreach (store.words[a]) if (!snap.exists(a) || snap[a] != store.words[a]) n++;
    return n;
  endfunction

  // Give the memory model the table store and 60-cycle reads without back-pressure
  initial begin
    open_store();
    u_mem.mem = store;
    u_mem.min_latency = 60;
    u_mem.max_latency = 60;
    u_mem.ready_percent = 100;
  end

  // Attribute encodings
  localparam bit [63:0] HL_RWXU = 64'h63c;  // R W X U, WB, AF
  localparam bit [63:0] HL_S2 = 64'h61c;  // R W X, WB, AF
  localparam bit [63:0] GL_ALL = 64'h67;  // P RW US A D

  ctx_t hctx, nctx, octx;

  // Build a host, a nested and a stage-2-off context
  task automatic build_contexts();
    hctx.mode = 0;
    hctx.vmid = 0;
    hctx.tagid = 12'h21;
    hctx.s1root = alloc_pa();
    hctx.s2root = 0;
    nctx.mode = 1;
    nctx.vmid = 16'h5;
    nctx.tagid = 12'h2;
    nctx.s2root = alloc_pa();
    g_s2root = nctx.s2root;
    g_nested = 1;
    nctx.s1root = alloc_gtable();
    octx.mode = 2;
    octx.vmid = 16'h7;
    octx.tagid = 12'h3;
    octx.s2root = 0;
    g_nested = 0;
    octx.s1root = alloc_gtable();
  endtask

  function automatic void use_nested();
    g_s2root = nctx.s2root;
    g_nested = 1;
  endfunction

  function automatic void use_s2off();
    g_nested = 0;
  endfunction

  `include "walk_tb_mark.svh"
  `include "walk_tb_cancel.svh"
  `include "walk_tb_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "modes";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int s = 0; s < NUM_SLICES; s++) for (int m = 0; m < NMSHR; m++) pend_v[s][m] = 0;
    $display("tb_walk: test %s seed %0d", test_name, seed);
    do_reset();
    build_contexts();
    run_test(test_name);
    drain();
    errors += store.errors + u_mem.protocol_errors;
    if (outstanding() != 0) fail("walks never returned");
    if (ack_count != batch_count)
      fail($sformatf("%0d acknowledgments for %0d batches", ack_count, batch_count));
    $display("tb_walk: %0d walks (%0d translations, %0d faults, %0d errors), %0d cycles",
             completed, ok_count, fault_count, error_count, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
