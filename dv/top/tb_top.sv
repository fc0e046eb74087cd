// Penstemon-TLB top-level testbench

module tb_top;
  import pst_tb_pkg::*;

  parameter NUM_CORES = 8;
  parameter NUM_SLICES = 4;
  parameter NUM_WALKERS = 8;
  localparam NUM_PORTS = 3 * NUM_CORES;

  typedef struct {
    bit [47:0] va;
    bit        write;
    bit        user;
    int        gap;
    int        seq;
    bit        use_id;
    bit [3:0]  id;
    longint    at;
  } lk_item_t;

  typedef struct {
    int     core;
    bit [2:0] mask;
    longint at;
    bit     quiet;
  } flush_item_t;

  typedef struct {
    longint cycle;
    int     core;
    bit [2:0] mask;
    int     cancelled;
  } flush_rec_t;

  typedef struct {
    bit [3:0]  kind;
    bit [47:0] addr;
    bit [11:0] tagid;
    bit [15:0] vmid;
    int        seq;
  } inv_item_t;

  // Clock, reset and DUT ports
  logic clk = 0;
  logic rst_n = 1;
  always #5 clk = ~clk;

  logic [NUM_PORTS-1:0] lk_req_valid;
  logic [NUM_PORTS-1:0] lk_req_ready;
  logic [NUM_PORTS*LK_ID_W-1:0] lk_req_id;
  logic [NUM_PORTS*VA_W-1:0] lk_req_va;
  logic [NUM_PORTS-1:0] lk_req_write;
  logic [NUM_PORTS-1:0] lk_req_user;
  logic [NUM_PORTS-1:0] lk_rsp_valid;
  logic [NUM_PORTS*LK_ID_W-1:0] lk_rsp_id;
  logic [NUM_PORTS*STATUS_W-1:0] lk_rsp_status;
  logic [NUM_PORTS*PA_W-1:0] lk_rsp_pa;
  logic [NUM_PORTS*SIZE_W-1:0] lk_rsp_size;
  logic [NUM_PORTS*MT_W-1:0] lk_rsp_memtype;
  logic [NUM_PORTS*PERM_W-1:0] lk_rsp_perm;
  logic [NUM_PORTS-1:0] lk_rsp_fault_stage;
  logic [NUM_PORTS*2-1:0] lk_rsp_fault_level;
  logic [NUM_PORTS*CAUSE_W-1:0] lk_rsp_fault_cause;
  logic [NUM_PORTS-1:0] lk_rsp_fault_table;
  logic [NUM_PORTS*VA_W-1:0] lk_rsp_fault_gva;
  logic [NUM_PORTS*PA_W-1:0] lk_rsp_fault_ipa;
  logic [NUM_CORES-1:0] lk_flush_valid = '0;
  logic [NUM_PORTS-1:0] lk_flush_ports = '0;
  logic [NUM_CORES-1:0] inv_req_valid;
  logic [NUM_CORES-1:0] inv_req_ready;
  logic [NUM_CORES*INV_TYPE_W-1:0] inv_req_type;
  logic [NUM_CORES*VA_W-1:0] inv_req_addr;
  logic [NUM_CORES*TAGID_W-1:0] inv_req_tagid;
  logic [NUM_CORES*VMID_W-1:0] inv_req_vmid;
  logic [NUM_CORES-1:0] inv_done;
  logic apb_psel, apb_penable, apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [ 3:0] apb_pstrb;
  logic [ 2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready, apb_pslverr;
  logic [3:0] m_axi_arid, m_axi_rid, m_axi_awid, m_axi_bid;
  logic [47:0] m_axi_araddr, m_axi_awaddr;
  logic [7:0] m_axi_arlen, m_axi_awlen;
  logic [2:0] m_axi_arsize, m_axi_awsize, m_axi_arprot, m_axi_awprot;
  logic [1:0] m_axi_arburst, m_axi_awburst, m_axi_rresp, m_axi_bresp;
  logic [3:0] m_axi_arcache, m_axi_awcache;
  logic m_axi_arlock, m_axi_arvalid, m_axi_arready, m_axi_rlast, m_axi_rvalid, m_axi_rready;
  logic m_axi_awlock, m_axi_awvalid, m_axi_awready, m_axi_wlast, m_axi_wvalid, m_axi_wready;
  logic m_axi_bvalid, m_axi_bready;
  logic [127:0] m_axi_rdata, m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic err_irq;

  pst_top #(
      .NUM_CORES  (NUM_CORES),
      .NUM_SLICES (NUM_SLICES),
      .NUM_WALKERS(NUM_WALKERS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .lk_req_valid(lk_req_valid),
      .lk_req_ready(lk_req_ready),
      .lk_req_id(lk_req_id),
      .lk_req_va(lk_req_va),
      .lk_req_write(lk_req_write),
      .lk_req_user(lk_req_user),
      .lk_rsp_valid(lk_rsp_valid),
      .lk_rsp_id(lk_rsp_id),
      .lk_rsp_status(lk_rsp_status),
      .lk_rsp_pa(lk_rsp_pa),
      .lk_rsp_size(lk_rsp_size),
      .lk_rsp_memtype(lk_rsp_memtype),
      .lk_rsp_perm(lk_rsp_perm),
      .lk_rsp_fault_stage(lk_rsp_fault_stage),
      .lk_rsp_fault_level(lk_rsp_fault_level),
      .lk_rsp_fault_cause(lk_rsp_fault_cause),
      .lk_rsp_fault_table(lk_rsp_fault_table),
      .lk_rsp_fault_gva(lk_rsp_fault_gva),
      .lk_rsp_fault_ipa(lk_rsp_fault_ipa),
      .lk_flush_valid(lk_flush_valid),
      .lk_flush_ports(lk_flush_ports),
      .inv_req_valid(inv_req_valid),
      .inv_req_ready(inv_req_ready),
      .inv_req_type(inv_req_type),
      .inv_req_addr(inv_req_addr),
      .inv_req_tagid(inv_req_tagid),
      .inv_req_vmid(inv_req_vmid),
      .inv_done(inv_done),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .err_irq(err_irq)
  );

  pst_tb_axi_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock(m_axi_arlock),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock(m_axi_awlock),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready)
  );

  // Environment
  pst_mem mem;
  pst_model model;
  pst_builder build;
  string test_name;
  int seed;
  int errors = 0;
  longint cycle = 0;
  longint max_cycles;
  longint stuck_limit;
  longint trace_from = -1;
  longint trace_to = -1;

  // Lookup driver and scoreboard state
  lk_item_t lk_q[NUM_PORTS][$];
  int lk_gap[NUM_PORTS];
  bit id_busy[NUM_PORTS][16];
  lookup_t pending[NUM_PORTS][16];
  int next_seq = 0;
  bit seq_done[int];
  rsp_t seq_rsp[int];
  int seq_latency[int];
  int seq_port[int];
  longint seq_accept[int];
  ctx_t seq_ctx[int];
  longint first_inv_accept = 0;
  int max_latency = 0;
  bit [47:0] max_latency_va;
  int max_latency_port;
  bit inv_seen_since_reset = 0;
  int outstanding = 0;
  longint responses = 0;
  longint resp_ok = 0;
  longint resp_fault = 0;
  longint resp_error = 0;
  int error_count_by_cause[16];

  // Flush driver and scoreboard state
  flush_item_t flush_q[$];
  flush_rec_t flush_log[$];
  bit [2:0] flush_next[NUM_CORES];
  longint flushes = 0;
  longint flush_pulses = 0;
  longint cancels = 0;
  bit seq_cancelled[int];
  longint seq_cancel_cycle[int];
  longint seq_answer_cycle[int];
  int cancelled_seq[NUM_PORTS][16];
  longint cancelled_cycle[NUM_PORTS][16];

  // Invalidation driver state
  inv_item_t inv_q[NUM_CORES][$];
  bit inv_busy[NUM_CORES];
  inv_t inv_cur[NUM_CORES];
  longint inv_raise[NUM_CORES];
  int inv_cur_seq[NUM_CORES];
  bit inv_seq_done[int];
  int inv_latency[int];
  int inv_next_seq = 0;
  int inv_outstanding = 0;
  int inv_max_latency = 0;
  bit inv_eager = 0;

  // Register model
  ctx_t active[NUM_CORES];
  ctx_t shadow[NUM_CORES];
  bit [31:0] reg_ctrl, reg_timeout, reg_retry, reg_scrub, reg_irq_enable;
  int apb_errors_expected = 0;
  bit apb_lock = 0;

  function void fail(string msg);
    errors++;
    if (errors <= 30) $display("[%0t] cycle %0d FAIL: %s", $time, cycle, msg);
  endfunction

  // Print the traffic of the cycles chosen by +trace_from and +trace_to
  function automatic bit tracing();
    return trace_from >= 0 && cycle >= trace_from && (trace_to < 0 || cycle <= trace_to);
  endfunction

  function automatic int core_of(int port);
    return port / 3;
  endfunction

  function automatic string ctx_str(ctx_t c);
    return $sformatf(
        "mode=%0d vmid=%0d pcid=%0d asid=%0d groot=%h hroot=%h s2root=%h",
        c.mode,
        c.vmid,
        c.pcid,
        c.asid,
        c.groot,
        c.hroot,
        c.s2root
    );
  endfunction

  // Register map model
  function automatic void reg_decode(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                                     bit [2:0] prot, output bit err, output bit check_read,
                                     output bit [31:0] rdata);
    int c;
    bit [5:0] off;
    err = 0;
    check_read = 1;
    rdata = 0;
    if (!prot[0] || (write && strb != 4'hF) || addr[1:0] != 0) begin
      err = 1;
      return;
    end
    if (addr < 12'h100) begin
      case (addr)
        REG_ID: begin
          err   = write;
          rdata = PST_ID_VALUE;
        end
        REG_CONFIG: begin
          err   = write;
          rdata = {8'd0, 8'(NUM_WALKERS), 8'(NUM_SLICES), 8'(NUM_CORES)};
        end
        REG_CTRL: begin
          err   = write && data[31:1] != 0;
          rdata = reg_ctrl;
        end
        REG_WALK_TIMEOUT: begin
          err   = write && data[31:20] != 0;
          rdata = reg_timeout;
        end
        REG_RETRY_LIMIT: begin
          err   = write && data[31:8] != 0;
          rdata = reg_retry;
        end
        REG_SCRUB_INTERVAL: begin
          err   = write && (data[31:16] != 0 || data == 0);
          rdata = reg_scrub;
        end
        REG_IRQ_STATUS: begin
          err = write && data[31:8] != 0;
          check_read = 0;
        end
        REG_IRQ_ENABLE: begin
          err   = write && data[31:8] != 0;
          rdata = reg_irq_enable;
        end
        REG_ERRLOG_INFO, REG_ERRLOG_ADDR_LO, REG_ERRLOG_ADDR_HI: begin
          err = write;
          check_read = 0;
        end
        REG_CANCEL_COUNT: begin
          err = 0;
          check_read = 0;
        end
        REG_ERRLOG_CLEAR: begin
          err   = write && data[31:1] != 0;
          rdata = 0;
        end
        default: begin
          if (addr >= REG_COUNT_BASE && addr < REG_COUNT_BASE + 32) check_read = 0;
          else err = 1;
        end
      endcase
      return;
    end
    c   = (addr - 12'h100) >> 6;
    off = addr[5:0];
    if (c >= NUM_CORES) begin
      err = 1;
      return;
    end
    case (off)
      CORE_MODE: begin
        err   = write && (data[31:2] != 0 || data[1:0] == MODE_RSVD);
        rdata = {30'd0, active[c].mode};
      end
      CORE_VMID: begin
        err   = write && data[31:16] != 0;
        rdata = {16'd0, shadow[c].vmid};
      end
      CORE_PCID: begin
        err   = write && data[31:12] != 0;
        rdata = {20'd0, shadow[c].pcid};
      end
      CORE_ASID: begin
        err   = write && data[31:12] != 0;
        rdata = {20'd0, shadow[c].asid};
      end
      CORE_GROOT_LO: begin
        err   = write && data[11:0] != 0;
        rdata = {shadow[c].groot[19:0], 12'd0};
      end
      CORE_GROOT_HI: begin
        err   = write && data[31:16] != 0;
        rdata = {16'd0, shadow[c].groot[35:20]};
      end
      CORE_HROOT_LO: begin
        err   = write && data[11:0] != 0;
        rdata = {shadow[c].hroot[19:0], 12'd0};
      end
      CORE_HROOT_HI: begin
        err   = write && data[31:16] != 0;
        rdata = {16'd0, shadow[c].hroot[35:20]};
      end
      CORE_S2ROOT_LO: begin
        err   = write && data[11:0] != 0;
        rdata = {shadow[c].s2root[19:0], 12'd0};
      end
      CORE_S2ROOT_HI: begin
        err   = write && data[31:16] != 0;
        rdata = {16'd0, shadow[c].s2root[35:20]};
      end
      CORE_COMMIT: begin
        err   = write && data[31:1] != 0;
        rdata = 0;
      end
      default: err = 1;
    endcase
  endfunction

  function automatic void reg_apply(bit [11:0] addr, bit [31:0] data);
    int c;
    if (addr < 12'h100) begin
      case (addr)
        REG_CTRL: reg_ctrl = data;
        REG_WALK_TIMEOUT: begin
          reg_timeout = data;
          model.timeout_limit = data;
        end
        REG_RETRY_LIMIT: begin
          reg_retry = data;
          model.retry_limit = data;
        end
        REG_SCRUB_INTERVAL: reg_scrub = data;
        REG_IRQ_ENABLE: reg_irq_enable = data;
        default: ;
      endcase
      return;
    end
    c = (addr - 12'h100) >> 6;
    case (addr[5:0])
      CORE_MODE: active[c].mode = data[1:0];
      CORE_VMID: shadow[c].vmid = data[15:0];
      CORE_PCID: shadow[c].pcid = data[11:0];
      CORE_ASID: shadow[c].asid = data[11:0];
      CORE_GROOT_LO: shadow[c].groot[19:0] = data[31:12];
      CORE_GROOT_HI: shadow[c].groot[35:20] = data[15:0];
      CORE_HROOT_LO: shadow[c].hroot[19:0] = data[31:12];
      CORE_HROOT_HI: shadow[c].hroot[35:20] = data[15:0];
      CORE_S2ROOT_LO: shadow[c].s2root[19:0] = data[31:12];
      CORE_S2ROOT_HI: shadow[c].s2root[35:20] = data[15:0];
      CORE_COMMIT:
      if (data[0]) begin
        bit [1:0] mode = active[c].mode;
        active[c] = shadow[c];
        active[c].mode = mode;
      end
      default: ;
    endcase
  endfunction

  function automatic void reg_reset();
    reg_ctrl = 1;
    reg_timeout = RESET_WALK_TIMEOUT;
    reg_retry = RESET_RETRY_LIMIT;
    reg_scrub = RESET_SCRUB_INTERVAL;
    reg_irq_enable = 0;
    if (model != null) begin
      model.timeout_limit = RESET_WALK_TIMEOUT;
      model.retry_limit   = RESET_RETRY_LIMIT;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      active[c] = '{default: 0};
      shadow[c] = '{default: 0};
    end
  endfunction

  // Context of a lookup as the model sees it
  function automatic ctx_t lookup_ctx(int core);
    ctx_t c = active[core];
    if (c.mode == MODE_HOST) begin
      c.vmid   = 0;
      c.s2root = 0;
    end
    return c;
  endfunction

  function automatic rsp_t sample_rsp(int p);
    rsp_t r;
    r.status = lk_rsp_status[p*STATUS_W+:STATUS_W];
    r.pa = lk_rsp_pa[p*PA_W+:PA_W];
    r.size = lk_rsp_size[p*SIZE_W+:SIZE_W];
    r.mt = lk_rsp_memtype[p*MT_W+:MT_W];
    r.perm = lk_rsp_perm[p*PERM_W+:PERM_W];
    r.fstage = lk_rsp_fault_stage[p];
    r.flevel = lk_rsp_fault_level[p*2+:2];
    r.cause = lk_rsp_fault_cause[p*CAUSE_W+:CAUSE_W];
    r.ftable = lk_rsp_fault_table[p];
    r.gva = lk_rsp_fault_gva[p*VA_W+:VA_W];
    r.ipa = lk_rsp_fault_ipa[p*PA_W+:PA_W];
    return r;
  endfunction

  function automatic void abandon_all();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < 16; i++) begin
        if (id_busy[p][i]) seq_done[pending[p][i].seq] = 1;
        id_busy[p][i] = 0;
      end
      lk_q[p].delete();
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (inv_busy[c]) inv_seq_done[inv_cur_seq[c]] = 1;
      inv_busy[c] = 0;
      inv_q[c].delete();
    end
    flush_q.delete();
    for (int p = 0; p < NUM_PORTS; p++) for (int i = 0; i < 16; i++) cancelled_cycle[p][i] = 0;
    outstanding = 0;
    inv_outstanding = 0;
  endfunction

  // Monitor, scoreboard and drivers, one edge at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_req_valid  <= 0;
      inv_req_valid <= 0;
      take_flush();
      drive_flush();
      abandon_all();
      reg_reset();
      inv_seen_since_reset = 0;
      if (!in_reset && model != null) model.note_reset($time);
      in_reset = 1;
    end else tick();
  end

  longint tick_time = -1000;

  task automatic tick();
    cycle++;
    tick_time = $time;
    in_reset = 0;

    // Check responses
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (lk_rsp_valid[p]) begin
        int id = lk_rsp_id[p*LK_ID_W+:LK_ID_W];
        rsp_t got = sample_rsp(p);
        string why;
        if (!id_busy[p][id]) begin
          if (cancelled_cycle[p][id] > 0)
            fail($sformatf(
                 "port %0d: response for ID %0d with no request outstanding, after lookup %0d of that ID was cancelled in cycle %0d",
                 p, id, cancelled_seq[p][id], cancelled_cycle[p][id]));
          else fail($sformatf("port %0d: response for ID %0d with no request outstanding", p, id));
        end else begin
          lookup_t lk = pending[p][id];
          id_busy[p][id] = 0;
          outstanding--;
          responses++;
          if (got.status == STATUS_OK) resp_ok++;
          else if (got.status == STATUS_FAULT) resp_fault++;
          else resp_error++;
          if (got.status == STATUS_ERROR) error_count_by_cause[got.cause]++;
          if (got.status == STATUS_CANCELLED)
            fail($sformatf("port %0d id %0d va %h accepted cycle %0d: response with status CANCELLED",
                           p, id, lk.va, lk.accept_cycle));
          seq_done[lk.seq] = 1;
          seq_rsp[lk.seq] = got;
          if (tracing())
            $display("trace %0t cycle %0d: port %0d id %0d va %h answered %s", $time, cycle, p, id,
                     lk.va, rsp_str(got));
          seq_latency[lk.seq] = int'(cycle - lk.accept_cycle);
          seq_answer_cycle[lk.seq] = cycle;
          if (seq_latency[lk.seq] < 2)
            fail($sformatf(
                 "port %0d id %0d va %h accepted cycle %0d: answered %0d cycles after acceptance, before cycle 2",
                 p, id, lk.va, lk.accept_cycle, seq_latency[lk.seq]));
          if (seq_latency[lk.seq] > max_latency) begin
            max_latency = seq_latency[lk.seq];
            max_latency_va = lk.va;
            max_latency_port = p;
          end
          model.now_cycle = cycle;
          if (!model.check(lk, got, why))
            fail($sformatf(
                 "port %0d id %0d va %h %s user=%0d accepted cycle %0d (%s): got %s, %s",
                 p,
                 id,
                 lk.va,
                 lk.acc == ACC_FETCH ? "fetch" : (lk.acc == ACC_STORE ? "store" : "load"),
                 lk.user,
                 lk.accept_cycle,
                 ctx_str(
                     lk.ctx
                 ),
                 rsp_str(
                     got
                 ),
                 why
                 ));
        end
      end
    end

    // Cancel the open lookups of flushed ports
    for (int c = 0; c < NUM_CORES; c++) begin
      bit [2:0] mask = lk_flush_ports[3*c+:3];
      if (!lk_flush_valid[c]) continue;
      flush_pulses++;
      if (mask == 0) continue;
      flushes++;
      flush_log.push_back('{cycle, c, mask, 0});
      for (int k = 0; k < 3; k++) begin
        int p = 3 * c + k;
        if (!mask[k]) continue;
        for (int i = 0; i < 16; i++) begin
          if (!id_busy[p][i] || pending[p][i].accept_cycle >= cycle) continue;
          id_busy[p][i] = 0;
          outstanding--;
          cancels++;
          flush_log[$].cancelled++;
          seq_done[pending[p][i].seq] = 1;
          seq_cancelled[pending[p][i].seq] = 1;
          seq_cancel_cycle[pending[p][i].seq] = cycle;
          cancelled_seq[p][i] = pending[p][i].seq;
          cancelled_cycle[p][i] = cycle;
          if (tracing())
            $display("trace %0t cycle %0d: port %0d id %0d va %h cancelled", $time, cycle, p, i,
                     pending[p][i].va);
        end
      end
      if (tracing())
        $display("trace %0t cycle %0d: core %0d flush mask %b, %0d cancelled", $time, cycle, c,
                 mask, flush_log[$].cancelled);
    end

    // Record accepted lookups
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (lk_req_valid[p] && lk_req_ready[p]) begin
        int id = lk_req_id[p*LK_ID_W+:LK_ID_W];
        lookup_t lk;
        lk.port = p;
        lk.id   = id;
        lk.seq  = cur_seq[p];
        lk.va   = lk_req_va[p*VA_W+:VA_W];
        lk.acc  = (p % 3 == 0) ? ACC_FETCH : (lk_req_write[p] ? ACC_STORE : ACC_LOAD);
        lk.user = lk_req_user[p];
        lk.ctx  = lookup_ctx(core_of(p));
        model.note_ctx(lk.ctx, $time);
        lk.accept_ps = $time;
        lk.accept_cycle = cycle;
        if (id_busy[p][id]) fail($sformatf("port %0d: ID %0d reused while outstanding", p, id));
        id_busy[p][id] = 1;
        pending[p][id] = lk;
        seq_accept[lk.seq] = cycle;
        seq_ctx[lk.seq] = lk.ctx;
        outstanding++;
        if (tracing())
          $display("trace %0t cycle %0d: port %0d id %0d va %h %s user=%0d accepted, %s", $time,
                   cycle, p, id, lk.va,
                   lk.acc == ACC_FETCH ? "fetch" : (lk.acc == ACC_STORE ? "store" : "load"),
                   lk.user, ctx_str(lk.ctx));
      end
    end

    // Completions, then new commands
    for (int c = 0; c < NUM_CORES; c++) begin
      if (inv_done[c]) begin
        if (!inv_busy[c]) fail($sformatf("core %0d: inv_done with no command outstanding", c));
        else begin
          inv_t done = inv_cur[c];
          int   latency = int'(cycle - inv_raise[c]);
          done.done_ps = $time;
          model.invs.push_back(done);
          inv_busy[c] = 0;
          inv_outstanding--;
          inv_seq_done[inv_cur_seq[c]] = 1;
          inv_latency[inv_cur_seq[c]]  = latency;
          if (tracing())
            $display("trace %0t cycle %0d: core %0d invalidation done", $time, cycle, c);
          if (latency > inv_max_latency) inv_max_latency = latency;
        end
      end
      if (inv_req_valid[c] && inv_req_ready[c]) begin
        if (inv_busy[c])
          fail($sformatf("core %0d: invalidation accepted while one is outstanding", c));
        inv_busy[c] = 1;
        if (!inv_seen_since_reset) first_inv_accept = cycle;
        inv_seen_since_reset = 1;
        inv_outstanding++;
        inv_cur[c].kind = inv_req_type[c*INV_TYPE_W+:INV_TYPE_W];
        inv_cur[c].page = inv_req_addr[c*VA_W+12+:PN_W];
        inv_cur[c].tagid = inv_req_tagid[c*TAGID_W+:TAGID_W];
        inv_cur[c].vmid = inv_req_vmid[c*VMID_W+:VMID_W];
        inv_cur[c].accept_ps = $time;
        inv_cur_seq[c] = inv_drive_seq[c];
        if (tracing())
          $display("trace %0t cycle %0d: core %0d invalidation type %0d page %h tag %0d vmid %0d accepted",
                   $time, cycle, c, inv_cur[c].kind, inv_cur[c].page, inv_cur[c].tagid,
                   inv_cur[c].vmid);
      end
    end

    // Register transfers
    if (apb_psel && apb_penable && apb_pready) begin
      bit err, check_read;
      bit [31:0] rdata;
      reg_decode(apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot, err, check_read, rdata);
      if (apb_pslverr != err)
        fail($sformatf(
             "APB %s %h data %h strb %h prot %h: PSLVERR %0d, expected %0d",
             apb_pwrite ? "write" : "read",
             apb_paddr,
             apb_pwdata,
             apb_pstrb,
             apb_pprot,
             apb_pslverr,
             err
             ));
      if (err) apb_errors_expected++;
      else if (apb_pwrite) reg_apply(apb_paddr, apb_pwdata);
      else if (check_read && apb_prdata != rdata)
        fail($sformatf("APB read %h: %h, expected %h", apb_paddr, apb_prdata, rdata));
    end

    // Take the flushes due in the next cycle
    take_flush();

    // Drive lookups
    begin
      logic [NUM_PORTS-1:0] valid_next = lk_req_valid;
      logic [NUM_PORTS*LK_ID_W-1:0] id_next = lk_req_id;
      logic [NUM_PORTS*VA_W-1:0] va_next = lk_req_va;
      logic [NUM_PORTS-1:0] write_next = lk_req_write;
      logic [NUM_PORTS-1:0] user_next = lk_req_user;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!lk_req_valid[p] || lk_req_ready[p]) begin
          valid_next[p] = 0;
          if (lk_gap[p] > 0) lk_gap[p]--;
          else if (lk_q[p].size() > 0) begin
            int free_ids[$];
            lk_item_t head = lk_q[p][0];
            bit flushing = flush_next[core_of(p)][p%3];

            // Take the IDs of a port flushed in the next cycle as free, because the
            // lookups that hold them are answered or cancelled by the end of it
            for (int i = 0; i < 16; i++) if (!id_busy[p][i] || flushing) free_ids.push_back(i);
            if (head.use_id) begin
              free_ids.delete();
              if (!id_busy[p][head.id] || flushing) free_ids.push_back(head.id);
            end
            if (head.at > cycle + 1) free_ids.delete();
            if (free_ids.size() > 0) begin
              lk_item_t it = lk_q[p].pop_front();
              valid_next[p] = 1;
              id_next[p*LK_ID_W+:LK_ID_W] = 4'(free_ids[$urandom%free_ids.size()]);
              va_next[p*VA_W+:VA_W] = it.va;
              write_next[p] = it.write;
              user_next[p] = it.user;
              cur_seq[p] = it.seq;
              lk_gap[p] = it.gap;
            end
          end
        end
      end
      lk_req_valid <= valid_next;
      lk_req_id <= id_next;
      lk_req_va <= va_next;
      lk_req_write <= write_next;
      lk_req_user <= user_next;
    end

    // Drive flushes
    drive_flush();

    // Drive invalidations
    begin
      logic [NUM_CORES-1:0] valid_next = inv_req_valid;
      logic [NUM_CORES*INV_TYPE_W-1:0] type_next = inv_req_type;
      logic [NUM_CORES*VA_W-1:0] addr_next = inv_req_addr;
      logic [NUM_CORES*TAGID_W-1:0] tagid_next = inv_req_tagid;
      logic [NUM_CORES*VMID_W-1:0] vmid_next = inv_req_vmid;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (inv_req_valid[c] && inv_req_ready[c]) valid_next[c] = 0;
        else if (!inv_req_valid[c] && (!inv_busy[c] || inv_eager) && inv_q[c].size() > 0) begin
          inv_item_t it = inv_q[c].pop_front();
          valid_next[c] = 1;
          type_next[c*INV_TYPE_W+:INV_TYPE_W] = it.kind;
          addr_next[c*VA_W+:VA_W] = it.addr;
          tagid_next[c*TAGID_W+:TAGID_W] = it.tagid;
          vmid_next[c*VMID_W+:VMID_W] = it.vmid;
          inv_drive_seq[c] = it.seq;
          inv_raise[c] = cycle + 1;
        end
      end
      inv_req_valid <= valid_next;
      inv_req_type  <= type_next;
      inv_req_addr  <= addr_next;
      inv_req_tagid <= tagid_next;
      inv_req_vmid  <= vmid_next;
    end

    // Watchdogs
    if (cycle > max_cycles) begin
      fail($sformatf("cycle watchdog at %0d cycles", cycle));
      end_test();
    end
    if (cycle % 256 == 0)
      for (int p = 0; p < NUM_PORTS; p++)
        for (int i = 0; i < 16; i++)
          if (id_busy[p][i] && cycle - pending[p][i].accept_cycle > stuck_limit) begin
            fail($sformatf(
                 "port %0d id %0d va %h: no response after %0d cycles",
                 p,
                 i,
                 pending[p][i].va,
                 stuck_limit
                 ));
            id_busy[p][i] = 0;
            outstanding--;
            seq_done[pending[p][i].seq] = 1;
          end
    if (mem.errors > reported_mem_errors) begin
      reported_mem_errors = mem.errors;
      fail({"memory model: ", mem.first_error});
    end
  endtask

  int cur_seq[NUM_PORTS];

  // Gather the flushes due in the next cycle, one mask per core
  function automatic void take_flush();
    flush_item_t keep[$];
    for (int c = 0; c < NUM_CORES; c++) flush_next[c] = 0;
    foreach (flush_q[k]) begin
      if (flush_q[k].at > cycle + 1) keep.push_back(flush_q[k]);
      else begin
        if (flush_q[k].at > 0 && flush_q[k].at < cycle + 1)
          fail($sformatf("stimulus: flush of core %0d for cycle %0d taken in cycle %0d",
                         flush_q[k].core, flush_q[k].at, cycle + 1));
        if (flush_q[k].quiet) flush_quiet[flush_q[k].core] |= flush_q[k].mask;
        else if (flush_q[k].mask == 0) flush_zero[flush_q[k].core] = 1;
        else flush_next[flush_q[k].core] |= flush_q[k].mask;
      end
    end
    flush_q = keep;
  endfunction

  // Drive the gathered flushes for one cycle. A valid with a mask of 0, and a mask
  // with the valid low, are driven only when a test asks for them.
  bit flush_zero[NUM_CORES];
  bit [2:0] flush_quiet[NUM_CORES];
  function automatic void drive_flush();
    logic [NUM_CORES-1:0] valid_next = '0;
    logic [NUM_PORTS-1:0] ports_next = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      valid_next[c] = flush_next[c] != 0 || flush_zero[c];
      ports_next[3*c+:3] = valid_next[c] ? flush_next[c] : flush_quiet[c];
      flush_next[c] = 0;
      flush_zero[c] = 0;
      flush_quiet[c] = 0;
    end
    lk_flush_valid <= valid_next;
    lk_flush_ports <= ports_next;
  endfunction
  int inv_drive_seq[NUM_CORES];
  int reported_mem_errors = 0;
  bit in_reset = 0;

  // Chosen-entry flips, served by the injectors bound into the arrays
  bit entry_req = 0;
  int entry_kind;
  bit [35:0] entry_page;
  bit [15:0] entry_vmid;
  int entry_flipped = 0;
  int entry_set;
  string entry_where;

  task automatic end_test();
    if (mem.errors > reported_mem_errors) fail({"memory model: ", mem.first_error});
    if (u_mem.protocol_errors > 0)
      fail($sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    $display(
        "summary: %0d responses (%0d ok, %0d fault, %0d error), %0d checked by the model (%0d from older table versions), %0d AXI reads, %0d AXI writes, max %0d reads outstanding",
        responses, resp_ok, resp_fault, resp_error, model.checked, model.used_old, u_mem.reads,
        u_mem.writes, u_mem.max_outstanding);
    bound_final();
    $display("longest lookup: %0d cycles (port %0d, va %h), longest invalidation: %0d cycles",
             max_latency, max_latency_port, max_latency_va, inv_max_latency);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", errors);
    $finish;
  endtask

  `include "pst_tb_bound.svh"

  // Tests and their helpers are static methods of a class, so that Verilator
  // compiles each once instead of inlining it at every call.
  class pst_tests;
    // Stimulus helpers
    static function automatic int issue(int port, bit [47:0] va, bit write = 0, bit user = 0,
                                        int gap = 0);
      lk_item_t it;
      it.va = va;
      it.write = write;
      it.user = user;
      it.gap = gap;
      it.seq = next_seq++;
      seq_port[it.seq] = port;
      lk_q[port].push_back(it);
      return it.seq;
    endfunction

    static task automatic wait_seq(int seq, int limit = 200000);
      int n = 0;
      while (!seq_done.exists(
          seq
      )) begin
        @(posedge clk);
        n++;
        if (n > limit) begin
          fail($sformatf("lookup %0d never answered", seq));
          return;
        end
      end
    endtask

    static task automatic lookup(int port, bit [47:0] va, bit write, bit user, output rsp_t r);
      int s = issue(port, va, write, user);
      wait_seq(s);
      r = seq_rsp.exists(s) ? seq_rsp[s] : '{default: 0};
    endtask

    static function automatic int invalidate_nb(int core, bit [3:0] kind, bit [47:0] addr,
                                                bit [11:0] tagid, bit [15:0] vmid);
      inv_item_t it;
      it.kind  = kind;
      it.addr  = addr;
      it.tagid = tagid;
      it.vmid  = vmid;
      it.seq   = inv_next_seq++;
      inv_q[core].push_back(it);
      return it.seq;
    endfunction

    static task automatic wait_inv(int seq, int limit = 100000);
      int n = 0;
      while (!inv_seq_done.exists(
          seq
      )) begin
        @(posedge clk);
        n++;
        if (n > limit) begin
          fail($sformatf("invalidation %0d never completed", seq));
          return;
        end
      end
    endtask

    static task automatic invalidate(int core, bit [3:0] kind, bit [47:0] addr, bit [11:0] tagid,
                                     bit [15:0] vmid);
      wait_inv(invalidate_nb(core, kind, addr, tagid, vmid));
    endtask

    // APB transfers, one at a time
    static task automatic apb(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                              output bit err, input bit [3:0] strb = 4'hF,
                              input bit [2:0] prot = 3'b001);
      while (apb_lock) @(posedge clk);
      apb_lock = 1;
      @(posedge clk);
      apb_psel <= 1;
      apb_penable <= 0;
      apb_pwrite <= write;
      apb_paddr <= addr;
      apb_pwdata <= wdata;
      apb_pstrb <= strb;
      apb_pprot <= prot;
      @(posedge clk);
      apb_penable <= 1;
      do @(posedge clk); while (!apb_pready);
      rdata = apb_prdata;
      err   = apb_pslverr;
      apb_psel <= 0;
      apb_penable <= 0;
      apb_lock = 0;
    endtask

    static task automatic reg_write(bit [11:0] addr, bit [31:0] data);
      bit [31:0] rd;
      bit err;
      apb(1, addr, data, rd, err);
      if (err) fail($sformatf("register write %h = %h returned PSLVERR", addr, data));
    endtask

    static task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
      bit err;
      apb(0, addr, 0, data, err);
      if (err) fail($sformatf("register read %h returned PSLVERR", addr));
    endtask

    static function automatic bit [11:0] core_reg(int core, bit [5:0] off);
      return REG_CORE_BASE + 12'(core) * REG_CORE_STRIDE + 12'(off);
    endfunction

    // Program and commit a whole context, mode last
    static task automatic set_ctx(int core, ctx_t c);
      reg_write(core_reg(core, CORE_VMID), {16'd0, c.vmid});
      reg_write(core_reg(core, CORE_PCID), {20'd0, c.pcid});
      reg_write(core_reg(core, CORE_ASID), {20'd0, c.asid});
      reg_write(core_reg(core, CORE_GROOT_LO), {c.groot[19:0], 12'd0});
      reg_write(core_reg(core, CORE_GROOT_HI), {16'd0, c.groot[35:20]});
      reg_write(core_reg(core, CORE_HROOT_LO), {c.hroot[19:0], 12'd0});
      reg_write(core_reg(core, CORE_HROOT_HI), {16'd0, c.hroot[35:20]});
      reg_write(core_reg(core, CORE_S2ROOT_LO), {c.s2root[19:0], 12'd0});
      reg_write(core_reg(core, CORE_S2ROOT_HI), {16'd0, c.s2root[35:20]});
      reg_write(core_reg(core, CORE_COMMIT), 1);
      reg_write(core_reg(core, CORE_MODE), {30'd0, c.mode});
    endtask

    static task automatic wait_idle(int limit = 100000);
      int n = 0;
      while (outstanding > 0 || inv_outstanding > 0 || queued() > 0) begin
        @(posedge clk);
        n++;
        if (n > limit) begin
          fail($sformatf(
               "not idle after %0d cycles: %0d lookups and %0d invalidations outstanding",
               limit,
               outstanding,
               inv_outstanding
               ));
          return;
        end
      end
    endtask

    static function automatic int queued();
      int n = 0;
      for (int p = 0; p < NUM_PORTS; p++) n += lk_q[p].size() + (lk_req_valid[p] ? 1 : 0);
      for (int c = 0; c < NUM_CORES; c++) n += inv_q[c].size() + (inv_req_valid[c] ? 1 : 0);
      return n;
    endfunction

    static task automatic finish_test();
      wait_idle();
      end_test();
    endtask

    static task automatic do_reset(int cycles = 5);
      @(negedge clk);
      rst_n = 0;
      repeat (cycles) @(negedge clk);
      rst_n = 1;
    endtask

    `include "pst_top_tests.svh"
    `include "pst_top_tests_bound.svh"
    `include "pst_top_tests_spec.svh"
    `include "pst_top_tests_wc.svh"
    `include "pst_top_tests_s2root.svh"
    `include "pst_top_tests_mark.svh"
    `include "pst_top_tests_flush.svh"
    `include "pst_top_tests_cancel.svh"
  endclass


  initial begin
    lk_req_valid = 0;
    lk_req_id = 0;
    lk_req_va = 0;
    lk_req_write = 0;
    lk_req_user = 0;
    inv_req_valid = 0;
    inv_req_type = 0;
    inv_req_addr = 0;
    inv_req_tagid = 0;
    inv_req_vmid = 0;
    apb_psel = 0;
    apb_penable = 0;
    apb_pwrite = 0;
    apb_paddr = 0;
    apb_pwdata = 0;
    apb_pstrb = 0;
    apb_pprot = 0;
    for (int p = 0; p < NUM_PORTS; p++) lk_gap[p] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("stuck_limit=%d", stuck_limit)) stuck_limit = 100000;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    #2 rst_n = 0;
    void'($urandom(seed));
    mem = new();
    model = new(mem);
    build = new(mem);
    u_mem.mem = mem;
    reg_reset();
    $display("test %s seed %0d, %0d cores, %0d slices, %0d walkers", test_name, seed, NUM_CORES,
             NUM_SLICES, NUM_WALKERS);
    repeat (4) @(negedge clk);
    rst_n = 1;
    begin
      bit found;
      pst_tests::run_spec_test(test_name, found);
      if (!found) pst_tests::run_mark_test(test_name, found);
      if (!found) pst_tests::run_s2root_test(test_name, found);
      if (!found) pst_tests::run_flush_test(test_name, found);
      if (!found) pst_tests::run_cancel_test(test_name, found);
      if (!found) pst_tests::run_test(test_name);
    end
    pst_tests::finish_test();
  end
endmodule

// Bind the L1 checkers in the two-core build only. At full size they make
// the compile about four times longer, and the L1 unit tests run them too.
`ifdef PST_TB_NUM_CORES_2
`include "pst_l1tlb_sva.sv"
`endif
