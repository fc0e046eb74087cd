// Memory port and update engine testbench

module tb_axi;

  `include "pst_defs.vh"

  localparam int NW = 8;
  localparam int NUM_IDS = 16;
  localparam int POISON_BIT = 40;
  localparam int NOEXCL_BIT = 41;
  localparam int CONTEND_BIT = 42;
  localparam int WPOISON_BIT = 43;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;
  initial #1 rst_n = 1'b0;

  // Walker side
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
  logic [NW-1:0] walk_stale;
  logic [CSR_RETRY_W-1:0] retry_limit;

  // Update engine to memory port
  logic xrd_valid;
  logic xrd_ready;
  logic [WCTX_W-1:0] xrd_ctx;
  logic [PA_W-1:0] xrd_addr;
  logic xrd_rsp_valid;
  logic [WCTX_W-1:0] xrd_rsp_ctx;
  logic [DESC_W-1:0] xrd_rsp_data;
  logic [1:0] xrd_rsp_resp;
  logic xwr_valid;
  logic xwr_ready;
  logic [WCTX_W-1:0] xwr_ctx;
  logic [PA_W-1:0] xwr_addr;
  logic [DESC_W-1:0] xwr_data;
  logic xwr_rsp_valid;
  logic [WCTX_W-1:0] xwr_rsp_ctx;
  logic [1:0] xwr_rsp_resp;
  logic xrel_valid;
  logic [WCTX_W-1:0] xrel_ctx;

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

  pst_adupd #(
      .NUM_WALKERS(NW)
  ) u_adupd (
      .clk(clk),
      .rst_n(rst_n),
      .walk_valid(ad_valid),
      .walk_ready(ad_ready),
      .walk_ctx(ad_ctx),
      .walk_addr(ad_addr),
      .walk_expect(ad_expect),
      .walk_set(ad_set),
      .walk_host(ad_host),
      .rsp_valid(ad_rsp_valid),
      .rsp_ctx(ad_rsp_ctx),
      .rsp_status(ad_rsp_status),
      .walk_stale(walk_stale),
      .cancel_valid(cancel_valid),
      .cancel_ctx(cancel_ctx),
      .csr_retry_limit(retry_limit),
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

  // Memory contents and behaviour per word
  pst_tb_pkg::pst_mem store = new();

  function automatic logic [63:0] init_value(logic [47:0] addr);
    logic [63:0] x;
    x = {16'h0, addr[47:3], 3'b0} * 64'h9E37_79B9_7F4A_7C15;
    return x ^ (x >> 29);
  endfunction

  // Host-format words are told apart from guest-format words by one address bit
  function automatic bit host_word(logic [47:0] addr);
    return addr[4];
  endfunction

  function automatic logic [1:0] error_resp();
    return $urandom_range(1) ? AXI_SLVERR : AXI_DECERR;
  endfunction

  // Fill the read and update regions and mark their error, refusal and contention words
  task automatic build_memory();
    logic [47:0] a;
    logic [47:0] base;
    for (int i = 0; i < 4096; i++) begin
      a = 48'h0080_0000 + i * 8;
      store.poke(a, init_value(a), pst_tb_pkg::FMT_NONE);
      a[POISON_BIT] = 1'b1;
      store.poison[a[47:3]] = error_resp();
    end
    for (int w = 0; w < 8 * 32 + 4; w++) begin
      base = (w < 8 * 32) ? 48'h0010_0000 + (w / 32) * 48'h1000 + (w % 32) * 8 :
          48'h0020_0000 + (w - 8 * 32) * 8;
      for (int region = 0; region < 5; region++) begin
        a = base;
        case (region)
          1: a[CONTEND_BIT] = 1'b1;
          2: a[NOEXCL_BIT] = 1'b1;
          3: a[POISON_BIT] = 1'b1;
          4: a[WPOISON_BIT] = 1'b1;
          default: ;
        endcase
        store.poke(a, init_value(a), host_word(a) ? pst_tb_pkg::FMT_HOST : pst_tb_pkg::FMT_GUEST);
        case (region)
          1: store.xbreak[a[47:3]] = 50;
          2: store.xrefuse[a[47:3]] = 1'b1;
          3: store.poison[a[47:3]] = error_resp();
          4: u_mem.write_poison[a[47:3]] = error_resp();
          default: ;
        endcase
      end
    end
  endtask

  // Run control
  int unsigned seed = 1;
  int unsigned run_cycles = 20000;
  int unsigned reset_at = 9000;
  bit stall_mode;
  int unsigned stall_limit = 400;
  longint unsigned cycle;
  bit issuing;
  int unsigned errors;

  // Report a failure. The run ends only after the current time step, so later
  // checks in that step still report here, and only the first gives the verdict.
  task automatic fail(input string msg);
    if (errors == 0) $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    else $display("tb_axi: further failure: %s (cycle %0d)", msg, cycle);
    errors++;
    $finish;
  endtask

  // Statistics
  int unsigned st_count[8];
  int unsigned n_rd_done;
  int unsigned n_rd_poison;
  int unsigned n_rd_cancel;
  int unsigned n_ad_cancel;
  int unsigned n_discard;
  int unsigned n_retry_pairs;
  int unsigned n_wr_poison;
  int unsigned n_stale;
  int unsigned n_rd_withdrawn;
  int unsigned n_rd_taken_cancelled;

  // ---------------------------------------------------------------------------
  // Memory port reference: IDs, order and routing
  typedef enum {
    K_RD,
    K_XRD
  } kind_e;
  typedef enum {
    X_READ,
    X_HELD,
    X_WRITE
  } xstate_e;
  typedef struct {
    kind_e kind;
    int ctx;
    logic [47:0] addr;
    bit cancelled;
  } acc_t;
  typedef struct {
    logic [3:0]  id;
    logic [47:0] addr;
    logic [63:0] data;
  } wexp_t;

  acc_t acc_q[$];
  bit id_busy[NUM_IDS];
  acc_t id_req[NUM_IDS];
  xstate_e id_xs[NUM_IDS];
  wexp_t aw_exp[$];
  wexp_t w_exp[$];

  // Expected port responses in the next cycle
  bit exp_rd;
  int exp_rd_ctx;
  logic [63:0] exp_rd_data;
  bit exp_rd_poison;
  bit exp_xrd;
  int exp_xrd_ctx;
  logic [63:0] exp_xrd_data;
  logic [1:0] exp_xrd_resp;
  bit exp_xwr;
  int exp_xwr_ctx;
  logic [1:0] exp_xwr_resp;

  function automatic int held_id(int ctx);
    int found;
    found = -1;
    for (int i = 0; i < NUM_IDS; i++) begin
      if (id_busy[i] && id_req[i].kind == K_XRD && !id_req[i].cancelled &&
          id_xs[i] == X_HELD && id_req[i].ctx == ctx) begin
        if (found >= 0) return -2;
        found = i;
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Update engine reference, one per context
  typedef enum {
    M_IDLE,
    M_RD,
    M_RDW,
    M_WR,
    M_WRW,
    M_REL,
    M_RSP
  } mstate_e;
  mstate_e m_state[NW];
  logic [47:0] m_addr[NW];
  logic [63:0] m_expect[NW];
  logic [63:0] m_set[NW];
  bit m_host[NW];
  logic [63:0] m_wdata[NW];
  int m_retries[NW];
  logic [AD_ST_W-1:0] m_status[NW];
  bit m_stale_seen[NW];

  // ---------------------------------------------------------------------------
  // Walker contexts
  typedef enum {
    C_IDLE,
    C_RD_PEND,
    C_RD_WAIT,
    C_AD_PEND,
    C_AD_WAIT
  } cstate_e;
  cstate_e c_state[NW];
  int c_gap[NW];
  int c_age[NW];
  logic [47:0] c_addr[NW];
  logic [63:0] c_expect[NW];
  logic [63:0] c_set[NW];
  bit c_host[NW];

  function automatic logic [63:0] ignore_mask(bit host);
    if (host) return ~(64'd1 << HD_AF);
    return ~((64'd1 << GD_A) | (64'd1 << GD_D));
  endfunction

  function automatic logic [47:0] pick_update_addr(int ctx);
    int r;
    logic [47:0] a;
    r = $urandom_range(99);
    a = 48'h0010_0000 + ctx * 48'h1000 + $urandom_range(31) * 8;
    if (r < 10) a = 48'h0020_0000 + $urandom_range(3) * 8;
    else if (r < 22) a[CONTEND_BIT] = 1'b1;
    else if (r < 27) a[NOEXCL_BIT] = 1'b1;
    else if (r < 32) a[POISON_BIT] = 1'b1;
    else if (r < 35) a[WPOISON_BIT] = 1'b1;
    return a;
  endfunction

  // Reset every reference when the block resets
  task automatic reset_models();
    acc_q.delete();
    aw_exp.delete();
    w_exp.delete();
    for (int i = 0; i < NUM_IDS; i++) id_busy[i] = 0;
    exp_rd  = 0;
    exp_xrd = 0;
    exp_xwr = 0;
    for (int c = 0; c < NW; c++) begin
      m_state[c] = M_IDLE;
      c_state[c] = C_IDLE;
      c_gap[c]   = $urandom_range(20);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  always @(posedge clk) begin
    if (!rst_n) begin
      if (rd_ready || ad_ready || xrd_ready || xwr_ready || rd_rsp_valid || ad_rsp_valid ||
          arvalid || awvalid || wvalid)
        fail("ready or valid high in reset");
      reset_models();
      rd_valid <= 1'b0;
      ad_valid <= 1'b0;
      cancel_valid <= 1'b0;
      walk_stale <= '0;
    end else begin
      bit cancel_now;
      int cctx;
      cycle++;
      cancel_now = cancel_valid;
      cctx = cancel_ctx;

      // Check port responses expected from the last beat
      if (rd_rsp_valid != exp_rd)
        fail($sformatf("rd_rsp_valid %0d, expected %0d", rd_rsp_valid, exp_rd));
      if (rd_rsp_valid && (rd_rsp_ctx != exp_rd_ctx || rd_rsp_data != exp_rd_data ||
                           rd_rsp_poison != exp_rd_poison))
        fail("read response payload");
      if (xrd_rsp_valid != exp_xrd)
        fail($sformatf("xrd_rsp_valid %0d, expected %0d", xrd_rsp_valid, exp_xrd));
      if (xrd_rsp_valid && (xrd_rsp_ctx != exp_xrd_ctx || xrd_rsp_data != exp_xrd_data ||
                            xrd_rsp_resp != exp_xrd_resp))
        fail("exclusive read response payload");
      if (xwr_rsp_valid != exp_xwr)
        fail($sformatf("xwr_rsp_valid %0d, expected %0d", xwr_rsp_valid, exp_xwr));
      if (xwr_rsp_valid && (xwr_rsp_ctx != exp_xwr_ctx || xwr_rsp_resp != exp_xwr_resp))
        fail("exclusive write response payload");
      exp_rd  = 0;
      exp_xrd = 0;
      exp_xwr = 0;

      // Update engine issue rules
      if (xrd_valid && xrd_ready) begin
        if (walk_stale[xrd_ctx]) fail("exclusive read issued for a stale context");
        if (m_state[xrd_ctx] != M_RD || xrd_addr != m_addr[xrd_ctx])
          fail("unexpected exclusive read");
        m_state[xrd_ctx] = M_RDW;
      end
      if (xwr_valid && xwr_ready) begin
        if (walk_stale[xwr_ctx]) fail("exclusive write issued for a stale context");
        if (m_state[xwr_ctx] != M_WR || xwr_addr != m_addr[xwr_ctx] || xwr_data != m_wdata[xwr_ctx])
          fail($sformatf("unexpected exclusive write ctx %0d data %h", xwr_ctx, xwr_data));
        m_state[xwr_ctx] = M_WRW;
      end
      for (int c = 0; c < NW; c++) begin
        if ((m_state[c] == M_RD || m_state[c] == M_WR) && walk_stale[c]) m_stale_seen[c] = 1;
      end

      // Update engine decisions on responses
      if (xrd_rsp_valid && !(cancel_now && cctx == xrd_rsp_ctx)) begin
        int c;
        c = xrd_rsp_ctx;
        if (m_state[c] != M_RDW) fail("exclusive read response for an idle pair");
        if (xrd_rsp_resp[1]) begin
          m_status[c] = AD_ST_POISON;
          m_state[c]  = M_REL;
        end else if (xrd_rsp_resp != AXI_EXOKAY) begin
          m_status[c] = AD_ST_NO_EXCL;
          m_state[c]  = M_REL;
        end else if (((xrd_rsp_data ^ m_expect[c]) & ignore_mask(m_host[c])) != 0) begin
          m_status[c] = AD_ST_CHANGED;
          m_state[c]  = M_REL;
        end else begin
          m_wdata[c] = xrd_rsp_data | m_set[c];
          m_state[c] = M_WR;
          m_stale_seen[c] = 0;
        end
      end
      if (xwr_rsp_valid && !(cancel_now && cctx == xwr_rsp_ctx)) begin
        int c;
        c = xwr_rsp_ctx;
        if (m_state[c] != M_WRW) fail("exclusive write response for an idle pair");
        if (xwr_rsp_resp == AXI_EXOKAY) begin
          m_status[c] = AD_ST_DONE;
          m_state[c]  = M_RSP;
        end else if (xwr_rsp_resp[1]) begin
          m_status[c] = AD_ST_POISON;
          m_state[c]  = M_RSP;
          n_wr_poison++;
        end else if (m_retries[c] >= retry_limit) begin
          m_status[c] = AD_ST_RETRY;
          m_state[c]  = M_RSP;
        end else begin
          m_retries[c]++;
          n_retry_pairs++;
          m_state[c] = M_RD;
          m_stale_seen[c] = 0;
        end
      end
      if (xrel_valid && !(cancel_now && cctx == xrel_ctx)) begin
        int c;
        c = xrel_ctx;
        if (m_state[c] == M_WR && m_stale_seen[c]) begin
          m_status[c] = AD_ST_ABORTED;
          m_state[c]  = M_RSP;
        end else if (m_state[c] == M_REL) begin
          m_state[c] = M_RSP;
        end else begin
          fail($sformatf("unexpected release for context %0d", c));
        end
      end
      if (ad_rsp_valid && !(cancel_now && cctx == ad_rsp_ctx)) begin
        int c;
        c = ad_rsp_ctx;
        if (ad_rsp_status == AD_ST_ABORTED && m_state[c] == M_RD && m_stale_seen[c]) begin
          m_state[c] = M_IDLE;
        end else if (m_state[c] == M_RSP && m_status[c] == ad_rsp_status) begin
          m_state[c] = M_IDLE;
        end else begin
          fail($sformatf(
               "update answer ctx %0d status %0d, model state %0d status %0d",
               c,
               ad_rsp_status,
               m_state[c],
               m_status[c]
               ));
        end
        if (c_state[c] != C_AD_WAIT) fail("update answer to a context that is not waiting");
        st_count[ad_rsp_status]++;
        c_state[c] = C_IDLE;
        c_gap[c]   = $urandom_range(8);
        walk_stale[c] <= 1'b0;
      end

      // Memory port: writes, releases and cancels
      if (xwr_valid && xwr_ready) begin
        int id;
        id = held_id(xwr_ctx);
        if (id < 0) fail("exclusive write without exactly one held pair");
        if (cancel_now && cctx == xwr_ctx) begin
          id_busy[id] = 0;
        end else begin
          wexp_t e;
          e.id   = id;
          e.addr = {xwr_addr[47:3], 3'b0};
          e.data = xwr_data;
          aw_exp.push_back(e);
          w_exp.push_back(e);
          id_xs[id] = X_WRITE;
        end
      end

      if (xrel_valid) begin
        int id;
        id = held_id(xrel_ctx);
        if (id == -2 || (id < 0 && !(cancel_now && cctx == xrel_ctx)))
          fail("release without exactly one held pair");
        if (id >= 0) id_busy[id] = 0;
      end
      if (cancel_now) begin
        foreach (acc_q[i]) if (acc_q[i].ctx == cctx) acc_q[i].cancelled = 1;
        for (int i = 0; i < NUM_IDS; i++) begin
          if (id_busy[i] && id_req[i].ctx == cctx && !id_req[i].cancelled) begin
            if (id_req[i].kind == K_XRD && id_xs[i] == X_HELD) id_busy[i] = 0;
            else id_req[i].cancelled = 1;
          end
        end
        if (m_state[cctx] != M_IDLE) n_ad_cancel++;
        m_state[cctx] = M_IDLE;
      end

      // Memory port: accepted requests
      if (rd_valid && rd_ready) begin
        acc_t a;
        a.kind = K_RD;
        a.ctx = rd_ctx;
        a.addr = rd_addr;
        a.cancelled = cancel_now && cctx == rd_ctx;
        if (a.cancelled) n_rd_taken_cancelled++;
        acc_q.push_back(a);
      end
      if (xrd_valid && xrd_ready) begin
        acc_t a;
        a.kind = K_XRD;
        a.ctx = xrd_ctx;
        a.addr = xrd_addr;
        a.cancelled = cancel_now && cctx == xrd_ctx;
        acc_q.push_back(a);
      end
      // AXI channels against the reference
      if (arvalid && arready) begin
        acc_t a;
        if (acc_q.size() == 0) fail("read address without a request");
        a = acc_q.pop_front();
        if (araddr != {a.addr[47:3], 3'b0} || arlock != (a.kind == K_XRD))
          fail($sformatf("read address %h lock %0d, expected %h", araddr, arlock, a.addr));
        if (id_busy[arid]) fail($sformatf("ID %0d reused while busy", arid));
        id_busy[arid] = 1;
        id_req[arid]  = a;
        id_xs[arid]   = X_READ;
      end
      if (awvalid && awready) begin
        wexp_t e;
        if (aw_exp.size() == 0) fail("write address without a request");
        e = aw_exp.pop_front();
        if (awid != e.id || awaddr != e.addr || !awlock) fail("write address payload");
      end
      if (wvalid && wready) begin
        wexp_t e;
        if (w_exp.size() == 0) fail("write data without a request");
        e = w_exp.pop_front();
        if ((e.addr[3] ? wdata[127:64] : wdata[63:0]) != e.data || !wlast)
          fail("write data payload");
      end
      if (rvalid && rready) begin
        acc_t a;
        logic [63:0] word;
        if (!id_busy[rid]) fail($sformatf("read data on free ID %0d", rid));
        a = id_req[rid];
        word = a.addr[3] ? rdata[127:64] : rdata[63:0];
        if (a.cancelled || (cancel_now && cctx == a.ctx)) begin
          id_busy[rid] = 0;
          n_discard++;
        end else if (a.kind == K_RD) begin
          id_busy[rid] = 0;
          exp_rd = 1;
          exp_rd_ctx = a.ctx;
          exp_rd_data = word;
          exp_rd_poison = rresp[1];
        end else begin
          id_xs[rid] = X_HELD;
          exp_xrd = 1;
          exp_xrd_ctx = a.ctx;
          exp_xrd_data = word;
          exp_xrd_resp = rresp;
        end
      end
      if (bvalid && bready) begin
        acc_t a;
        if (!id_busy[bid] || id_xs[bid] != X_WRITE)
          fail($sformatf("write response on ID %0d", bid));
        a = id_req[bid];
        id_busy[bid] = 0;
        if (!(a.cancelled || (cancel_now && cctx == a.ctx))) begin
          exp_xwr = 1;
          exp_xwr_ctx = a.ctx;
          exp_xwr_resp = bresp;
        end
      end

      // Walker contexts: reads answered
      if (rd_rsp_valid && !(cancel_now && cctx == rd_rsp_ctx)) begin
        int c;
        logic [63:0] want;
        c = rd_rsp_ctx;
        if (c_state[c] != C_RD_WAIT)
          fail($sformatf("read answer to context %0d that is not waiting", c));
        want = u_mem.read_word(c_addr[c]);
        if (rd_rsp_poison != c_addr[c][POISON_BIT]) fail("poison flag");
        if (!rd_rsp_poison && rd_rsp_data != want) fail("read data");
        if (rd_rsp_poison) n_rd_poison++;
        else n_rd_done++;
        c_state[c] = C_IDLE;
        c_gap[c]   = $urandom_range(6);
      end
      if (ad_valid && ad_ready) begin
        int c;
        c = ad_ctx;
        m_state[c] = M_RD;
        m_addr[c] = ad_addr;
        m_expect[c] = ad_expect;
        m_set[c] = ad_set;
        m_host[c] = ad_host;
        m_retries[c] = 0;
        m_stale_seen[c] = 0;
        c_state[c] = C_AD_WAIT;
        c_age[c] = 0;
      end
      if (rd_valid && rd_ready) begin
        c_state[rd_ctx] = C_RD_WAIT;
        c_age[rd_ctx]   = 0;
      end
      if (cancel_now) begin
        if (c_state[cctx] == C_RD_WAIT) n_rd_cancel++;
        if (c_state[cctx] == C_RD_PEND) n_rd_withdrawn++;
        c_state[cctx] = C_IDLE;
        c_gap[cctx]   = $urandom_range(4);
        walk_stale[cctx] <= 1'b0;
      end

      // Start new work
      for (int c = 0; c < NW; c++) begin
        c_age[c]++;
        if (c_state[c] == C_IDLE && issuing) begin
          if (c_gap[c] > 0) c_gap[c]--;
          else if ($urandom_range(99) < 60) begin
            c_addr[c] = 48'h0080_0000 + $urandom_range(4095) * 8;
            if ($urandom_range(99) < 8) c_addr[c][POISON_BIT] = 1'b1;
            c_state[c] = C_RD_PEND;
            c_age[c]   = 0;
          end else begin
            logic [63:0] v;
            c_addr[c] = pick_update_addr(c);
            c_host[c] = host_word(c_addr[c]);
            v = u_mem.read_word(c_addr[c]);
            c_expect[c] = v ^ (~ignore_mask(c_host[c]) & {$urandom(), $urandom()});
            if ($urandom_range(99) < 12) c_expect[c] ^= 64'd1 << $urandom_range(63);
            if (c_host[c]) c_set[c] = 64'd1 << HD_AF;
            else c_set[c] = (64'd1 << GD_A) | ($urandom_range(1) ? (64'd1 << GD_D) : 64'd0);
            c_state[c] = C_AD_PEND;
          end
        end
      end

      // Drive the read port, withdrawing a held read of a cancelled context
      if (rd_valid && !rd_ready && cancel_now && cctx == rd_ctx) rd_valid <= 1'b0;
      else if (!rd_valid || rd_ready) begin
        int pick;
        pick = -1;
        for (int k = 0; k < NW; k++) begin
          int c;
          c = (k + cycle) % NW;
          if (pick < 0 && c_state[c] == C_RD_PEND && !(rd_valid && rd_ready && rd_ctx == c))
            pick = c;
        end
        rd_valid <= (pick >= 0);
        if (pick >= 0) begin
          rd_ctx  <= pick;
          rd_addr <= c_addr[pick];
        end
      end

      // Drive the update port
      if (!ad_valid || ad_ready) begin
        int pick;
        pick = -1;
        for (int k = 0; k < NW; k++) begin
          int c;
          c = (k + 3 * cycle) % NW;
          if (pick < 0 && c_state[c] == C_AD_PEND && !(ad_valid && ad_ready && ad_ctx == c))
            pick = c;
        end
        ad_valid <= (pick >= 0);
        if (pick >= 0) begin
          ad_ctx <= pick;
          ad_addr <= c_addr[pick];
          ad_expect <= c_expect[pick];
          ad_set <= c_set[pick];
          ad_host <= c_host[pick];
        end
      end

      // Cancel a slow read or an update now and then
      cancel_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        for (int c = 0; c < NW; c++) begin
          if (pick < 0 && c_state[c] == C_RD_WAIT && c_age[c] > 60 && $urandom_range(99) < 30)
            pick = c;
          if (pick < 0 && c_state[c] == C_AD_WAIT && $urandom_range(999) < 3) pick = c;
          if (pick < 0 && stall_mode && c_age[c] > stall_limit &&
              (c_state[c] == C_RD_WAIT || c_state[c] == C_AD_WAIT ||
               (c_state[c] == C_RD_PEND && rd_valid && rd_ctx == c)))
            pick = c;
        end
        if (pick >= 0 && !(cancel_now && cctx == pick)) begin
          cancel_valid <= 1'b1;
          cancel_ctx   <= pick;
        end
      end

      // Mark updates stale now and then
      for (int c = 0; c < NW; c++) begin
        if (c_state[c] == C_AD_WAIT && !walk_stale[c] && $urandom_range(999) < 8) begin
          walk_stale[c] <= 1'b1;
          n_stale++;
        end
      end

      // Another agent edits shared and private descriptors
      if ($urandom_range(99) < 4) begin
        logic [47:0] a;
        logic [63:0] v;
        a = (($urandom_range(1) == 0) ? 48'h0020_0000 + $urandom_range(3) * 8 :
             48'h0010_0000 + $urandom_range(NW - 1) * 48'h1000 + $urandom_range(31) * 8);
        v = u_mem.read_word(a);
        if ($urandom_range(99) < 80) v ^= (64'd1 << GD_A) | (64'd1 << HD_AF);
        else v ^= 64'd1 << (12 + $urandom_range(30));
        u_mem.write_word(a, v);
      end
    end
  end

  // Sequence
  initial begin
    int unsigned drain;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("stall=%d", stall_mode));
    void'($urandom(seed));
    retry_limit = 8'($urandom_range(3));
    build_memory();
    u_mem.mem = store;
    u_mem.min_latency = 1;
    u_mem.max_latency = 40;
    u_mem.long_percent = 5;
    u_mem.long_latency = 300;
    u_mem.response_percent = 90;
    $display("tb_axi: seed %0d, %0d cycles, retry limit %0d", seed, run_cycles, retry_limit);
    rd_valid = 0;
    ad_valid = 0;
    cancel_valid = 0;
    walk_stale = '0;
    issuing = 1;
    reset_at = run_cycles / 2;

    // Run the first half
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (cycle < reset_at / 2) @(posedge clk);

    // Hold ARREADY and AWREADY low for longer than the contexts' timeout
    if (stall_mode) begin
      $display("tb_axi: ARREADY and AWREADY held low at cycle %0d for %0d cycles", cycle,
               4 * stall_limit);
      u_mem.ar_hold = 1'b1;
      u_mem.aw_hold = 1'b1;
      repeat (4 * stall_limit) @(posedge clk);
      if (!arvalid) fail("no read address held on the bus during the stall");
      u_mem.ar_hold = 1'b0;
      u_mem.aw_hold = 1'b0;
      $display("tb_axi: released, %0d held reads withdrawn, %0d late beats discarded so far",
               n_rd_withdrawn, n_discard);
    end
    while (cycle < reset_at) @(posedge clk);

    // Reset in mid-traffic
    $display("tb_axi: reset in mid-traffic at cycle %0d", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("tb_axi: reset released");
    while (cycle < run_cycles) begin
      @(posedge clk);
      if (cycle % 5000 == 0)
        $display("tb_axi: cycle %0d, %0d updates answered", cycle, st_count.sum());
    end

    // Drain every context
    issuing = 0;
    drain   = 0;
    while (1) begin
      bit busy;
      @(posedge clk);
      busy = rd_valid || ad_valid;
      for (int c = 0; c < NW; c++) if (c_state[c] != C_IDLE) busy = 1;
      for (int i = 0; i < NUM_IDS; i++) if (id_busy[i]) busy = 1;
      if (!busy) break;
      drain++;
      if (drain > 20000) fail("drain watchdog: contexts or IDs still busy");
    end
    repeat (5) @(posedge clk);
    if (u_axi.axi_id_busy != 0) fail("memory port holds IDs after the drain");

    $display("tb_axi: reads %0d poisoned %0d cancelled %0d, late beats discarded %0d", n_rd_done,
             n_rd_poison, n_rd_cancel, n_discard);
    $display("tb_axi: updates done %0d changed %0d retry %0d no_excl %0d poison %0d aborted %0d",
             st_count[AD_ST_DONE], st_count[AD_ST_CHANGED], st_count[AD_ST_RETRY],
             st_count[AD_ST_NO_EXCL], st_count[AD_ST_POISON], st_count[AD_ST_ABORTED]);
    $display(
        "tb_axi: retried pairs %0d, cancelled updates %0d, stale marks %0d, out-of-order beats %0d",
        n_retry_pairs, n_ad_cancel, n_stale, u_mem.out_of_order);
    $display("tb_axi: exclusive write errors %0d", n_wr_poison);
    $display("tb_axi: held reads withdrawn %0d, reads taken in their cancel cycle %0d",
             n_rd_withdrawn, n_rd_taken_cancelled);
    if (stall_mode && (n_rd_withdrawn == 0 || n_rd_taken_cancelled == 0))
      fail("no held read withdrawn, or none taken in its cancel cycle");

    // Every scenario must have happened
    if (n_rd_done == 0 || n_rd_poison == 0 || n_rd_cancel == 0 || n_discard == 0)
      fail("read scenarios not all exercised");
    if (st_count[AD_ST_DONE] == 0 || st_count[AD_ST_CHANGED] == 0 || st_count[AD_ST_NO_EXCL] == 0 ||
        st_count[AD_ST_POISON] == 0 || st_count[AD_ST_ABORTED] == 0)
      fail("update outcomes not all exercised");
    if (n_retry_pairs == 0 || u_mem.out_of_order == 0 || n_wr_poison == 0)
      fail("retries, reordering or write errors not exercised");
    if (st_count[AD_ST_RETRY] == 0) fail("retry exhaustion not exercised");
    if (u_mem.protocol_errors != 0 || store.errors != 0)
      fail($sformatf("%0d AXI protocol errors, %0d memory errors, first: %s",
                     u_mem.protocol_errors, store.errors, store.first_error));
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    int unsigned limit;
    limit = 400000;
    repeat (limit) @(posedge clk);
    fail($sformatf("watchdog after %0d cycles", limit));
  end

endmodule
