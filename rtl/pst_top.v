// Penstemon-TLB top level

module pst_top (
    clk,
    rst_n,
    lk_req_valid,
    lk_req_ready,
    lk_req_id,
    lk_req_va,
    lk_req_write,
    lk_req_user,
    lk_rsp_valid,
    lk_rsp_id,
    lk_rsp_status,
    lk_rsp_pa,
    lk_rsp_size,
    lk_rsp_memtype,
    lk_rsp_perm,
    lk_rsp_fault_stage,
    lk_rsp_fault_level,
    lk_rsp_fault_cause,
    lk_rsp_fault_table,
    lk_rsp_fault_gva,
    lk_rsp_fault_ipa,
    lk_flush_valid,
    lk_flush_ports,
    inv_req_valid,
    inv_req_ready,
    inv_req_type,
    inv_req_addr,
    inv_req_tagid,
    inv_req_vmid,
    inv_done,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    err_irq
);

  parameter NUM_CORES = 8;
  parameter NUM_SLICES = 4;
  parameter NUM_WALKERS = 8;

  `include "pst_defs.vh"

  localparam NUM_PORTS = 3 * NUM_CORES;
  localparam NUM_TLBS = 2 * NUM_CORES;
  localparam ITLB_ENTRIES = 32;
  localparam DTLB_ENTRIES = 48;

  input clk;
  input rst_n;

  // Lookup ports, three per core: fetch, data 0, data 1
  input [NUM_PORTS-1:0] lk_req_valid;
  output [NUM_PORTS-1:0] lk_req_ready;
  input [NUM_PORTS*LK_ID_W-1:0] lk_req_id;
  input [NUM_PORTS*VA_W-1:0] lk_req_va;
  input [NUM_PORTS-1:0] lk_req_write;
  input [NUM_PORTS-1:0] lk_req_user;
  output [NUM_PORTS-1:0] lk_rsp_valid;
  output [NUM_PORTS*LK_ID_W-1:0] lk_rsp_id;
  output [NUM_PORTS*STATUS_W-1:0] lk_rsp_status;
  output [NUM_PORTS*PA_W-1:0] lk_rsp_pa;
  output [NUM_PORTS*SIZE_W-1:0] lk_rsp_size;
  output [NUM_PORTS*MT_W-1:0] lk_rsp_memtype;
  output [NUM_PORTS*PERM_W-1:0] lk_rsp_perm;
  output [NUM_PORTS-1:0] lk_rsp_fault_stage;
  output [NUM_PORTS*2-1:0] lk_rsp_fault_level;
  output [NUM_PORTS*CAUSE_W-1:0] lk_rsp_fault_cause;
  output [NUM_PORTS-1:0] lk_rsp_fault_table;
  output [NUM_PORTS*VA_W-1:0] lk_rsp_fault_gva;
  output [NUM_PORTS*PA_W-1:0] lk_rsp_fault_ipa;

  // Flush ports, one per core
  input [NUM_CORES-1:0] lk_flush_valid;
  input [NUM_PORTS-1:0] lk_flush_ports;

  // Invalidation ports, one per core
  input [NUM_CORES-1:0] inv_req_valid;
  output [NUM_CORES-1:0] inv_req_ready;
  input [NUM_CORES*INV_TYPE_W-1:0] inv_req_type;
  input [NUM_CORES*VA_W-1:0] inv_req_addr;
  input [NUM_CORES*TAGID_W-1:0] inv_req_tagid;
  input [NUM_CORES*VMID_W-1:0] inv_req_vmid;
  output [NUM_CORES-1:0] inv_done;

  // APB4 slave
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [11:0] apb_paddr;
  input [31:0] apb_pwdata;
  input [3:0] apb_pstrb;
  input [2:0] apb_pprot;
  output [31:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;

  // AXI4 master
  output [AXI_ID_W-1:0] m_axi_arid;
  output [PA_W-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output m_axi_arlock;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  output m_axi_arvalid;
  input m_axi_arready;
  input [AXI_ID_W-1:0] m_axi_rid;
  input [AXI_DATA_W-1:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;
  output [AXI_ID_W-1:0] m_axi_awid;
  output [PA_W-1:0] m_axi_awaddr;
  output [7:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output m_axi_awlock;
  output [3:0] m_axi_awcache;
  output [2:0] m_axi_awprot;
  output m_axi_awvalid;
  input m_axi_awready;
  output [AXI_DATA_W-1:0] m_axi_wdata;
  output [AXI_DATA_W/8-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [AXI_ID_W-1:0] m_axi_bid;
  input [1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;

  output err_irq;

  // Register block outputs
  wire [NUM_CORES*CTX_W-1:0] csr_core_ctx;
  wire [CSR_TIMEOUT_W-1:0] csr_walk_timeout;
  wire [CSR_RETRY_W-1:0] csr_retry_limit;
  wire [CSR_SCRUB_W-1:0] csr_scrub_interval;
  wire csr_scrub_en;
  wire [RAS_NUM_CLASSES-1:0] csr_irq_enable;
  wire [RAS_NUM_CLASSES-1:0] csr_irq_clear;
  wire csr_log_clear;
  wire [RAS_NUM_CLASSES-1:0] csr_count_clear;
  wire csr_cancel_clear;
  wire csr_ras_valid;
  wire [RASE_W-1:0] csr_ras_event;

  // RAS outputs
  wire [RAS_NUM_CLASSES-1:0] ras_irq_status;
  wire ras_log_valid;
  wire ras_log_overflow;
  wire [RAS_CLASS_W-1:0] ras_log_class;
  wire [RAS_SRC_W-1:0] ras_log_src;
  wire [CORE_W-1:0] ras_log_core;
  wire [PA_W-1:0] ras_log_addr;
  wire [RAS_NUM_CLASSES*RAS_CNT_W-1:0] ras_counts;
  wire [RAS_CNT_W-1:0] ras_cancel_count;

  // Shootdown broadcast
  wire sdn_bc_valid;
  wire [INVD_W-1:0] sdn_bc_desc;
  wire [EPOCH_W-1:0] sdn_bc_epoch;
  wire sdn_bc_first;
  wire sdn_bc_last;
  wire sdn_bc_single;
  wire [EPOCH_W-1:0] sdn_epoch;
  wire sdn_ras_valid;
  wire [RASE_W-1:0] sdn_ras_event;

  // L1 side
  wire [NUM_TLBS-1:0] l1_mreq_valid;
  wire [NUM_TLBS*MREQ_W-1:0] l1_mreq;
  wire [NUM_TLBS-1:0] l1_inv_ack;
  wire [NUM_TLBS-1:0] l1_old_fill;
  wire [NUM_TLBS-1:0] l1_ras_valid;
  wire [NUM_TLBS*RASE_W-1:0] l1_ras_event;
  wire [NUM_TLBS*RAS_NUM_W-1:0] l1_ras_count;
  wire [NUM_TLBS*MQ_ENTRIES-1:0] l1_mq_orphan;

  // Crossbar side
  wire [NUM_TLBS-1:0] xbar_mreq_ready;
  wire [NUM_TLBS-1:0] xbar_notice_valid;
  wire [NUM_TLBS*MQ_ID_W-1:0] xbar_notice_mqid;
  wire [NUM_TLBS-1:0] xbar_fill_valid;
  wire [NUM_TLBS*MQ_ID_W-1:0] xbar_fill_mqid;
  wire [NUM_TLBS*RREC_W-1:0] xbar_fill_rec;
  wire [NUM_SLICES-1:0] xbar_sreq_valid;
  wire [NUM_SLICES*SREQ_W-1:0] xbar_sreq;
  wire [NUM_SLICES-1:0] xbar_ret_credit;
  wire xbar_old_fill;

  // Slice side
  wire [NUM_SLICES-1:0] slice_sreq_credit;
  wire [NUM_SLICES-1:0] slice_ret_pre_valid;
  wire [NUM_SLICES*TLB_ID_W-1:0] slice_ret_pre_dest;
  wire [NUM_SLICES*MQ_ID_W-1:0] slice_ret_pre_mqid;
  wire [NUM_SLICES-1:0] slice_ret_valid;
  wire [NUM_SLICES*TLB_ID_W-1:0] slice_ret_dest;
  wire [NUM_SLICES*MQ_ID_W-1:0] slice_ret_mqid;
  wire [NUM_SLICES*RREC_W-1:0] slice_ret_rec;
  wire [NUM_SLICES-1:0] slice_wreq_valid;
  wire [NUM_SLICES*WREQ_W-1:0] slice_wreq;
  wire [NUM_SLICES-1:0] slice_inv_ack;
  wire [NUM_SLICES-1:0] slice_old_fill;
  wire [NUM_SLICES-1:0] slice_ras_valid;
  wire [NUM_SLICES*RASE_W-1:0] slice_ras_event;
  wire [NUM_SLICES*RAS_NUM_W-1:0] slice_ras_count;
  wire [NUM_SLICES*MSHR_SLOTS-1:0] slice_wcancel;

  // Walker side
  wire [NUM_SLICES-1:0] walk_wreq_ready;
  wire [NUM_SLICES-1:0] walk_wrsp_valid;
  wire [MSHR_ID_W-1:0] walk_wrsp_mshr;
  wire [RREC_W-1:0] walk_wrsp_rec;
  wire walk_s1_lk_valid;
  wire [S1K_W-1:0] walk_s1_lk_key;
  wire walk_s2_lk_valid;
  wire [VMID_W-1:0] walk_s2_lk_vmid;
  wire [PN_W-1:0] walk_s2_lk_ipa;
  wire walk_s1_fill_valid;
  wire [S1F_W-1:0] walk_s1_fill;
  wire [EPOCH_W-1:0] walk_s1_fill_epoch;
  wire walk_s2wc_fill_valid;
  wire [S2F_W-1:0] walk_s2wc_fill;
  wire [EPOCH_W-1:0] walk_s2wc_fill_epoch;
  wire walk_ntlb_fill_valid;
  wire [NTF_W-1:0] walk_ntlb_fill;
  wire [EPOCH_W-1:0] walk_ntlb_fill_epoch;
  wire walk_rd_valid;
  wire [WCTX_W-1:0] walk_rd_ctx;
  wire [PA_W-1:0] walk_rd_addr;
  wire walk_cancel_valid;
  wire [WCTX_W-1:0] walk_cancel_ctx;
  wire walk_ad_valid;
  wire [WCTX_W-1:0] walk_ad_ctx;
  wire [PA_W-1:0] walk_ad_addr;
  wire [DESC_W-1:0] walk_ad_expect;
  wire [DESC_W-1:0] walk_ad_set;
  wire walk_ad_host;
  wire [NUM_WALKERS-1:0] walk_stale;
  wire walk_inv_ack;
  wire walk_old_fill;
  wire walk_ras_valid;
  wire [RASE_W-1:0] walk_ras_event;
  wire walk_cancel_count;

  // Walk caches
  wire [S1R_W_TOTAL-1:0] pwc_s1_rsp;
  wire [S2R_W_TOTAL-1:0] pwc_s2_rsp;
  wire pwc_inv_ack;
  wire pwc_ras_valid;
  wire [RASE_W-1:0] pwc_ras_event;
  wire [RAS_NUM_W-1:0] pwc_ras_count;

  // Update engine
  wire ad_walk_ready;
  wire ad_rsp_valid;
  wire [WCTX_W-1:0] ad_rsp_ctx;
  wire [AD_ST_W-1:0] ad_rsp_status;
  wire ad_xrd_valid;
  wire [WCTX_W-1:0] ad_xrd_ctx;
  wire [PA_W-1:0] ad_xrd_addr;
  wire ad_xwr_valid;
  wire [WCTX_W-1:0] ad_xwr_ctx;
  wire [PA_W-1:0] ad_xwr_addr;
  wire [DESC_W-1:0] ad_xwr_data;
  wire ad_xrel_valid;
  wire [WCTX_W-1:0] ad_xrel_ctx;

  // Memory port
  wire axi_rd_ready;
  wire axi_rd_rsp_valid;
  wire [WCTX_W-1:0] axi_rd_rsp_ctx;
  wire [DESC_W-1:0] axi_rd_rsp_data;
  wire axi_rd_rsp_poison;
  wire axi_xrd_ready;
  wire axi_xrd_rsp_valid;
  wire [WCTX_W-1:0] axi_xrd_rsp_ctx;
  wire [DESC_W-1:0] axi_xrd_rsp_data;
  wire [1:0] axi_xrd_rsp_resp;
  wire axi_xwr_ready;
  wire axi_xwr_rsp_valid;
  wire [WCTX_W-1:0] axi_xwr_rsp_ctx;
  wire [1:0] axi_xwr_rsp_resp;

  // Register block
  pst_csr #(
      .NUM_CORES  (NUM_CORES),
      .NUM_SLICES (NUM_SLICES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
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
      .csr_core_ctx(csr_core_ctx),
      .csr_walk_timeout(csr_walk_timeout),
      .csr_retry_limit(csr_retry_limit),
      .csr_scrub_interval(csr_scrub_interval),
      .csr_scrub_en(csr_scrub_en),
      .csr_irq_enable(csr_irq_enable),
      .csr_irq_clear(csr_irq_clear),
      .csr_log_clear(csr_log_clear),
      .csr_count_clear(csr_count_clear),
      .csr_cancel_clear(csr_cancel_clear),
      .csr_ras_valid(csr_ras_valid),
      .csr_ras_event(csr_ras_event),
      .ras_irq_status(ras_irq_status),
      .ras_log_valid(ras_log_valid),
      .ras_log_overflow(ras_log_overflow),
      .ras_log_class(ras_log_class),
      .ras_log_src(ras_log_src),
      .ras_log_core(ras_log_core),
      .ras_log_addr(ras_log_addr),
      .ras_counts(ras_counts),
      .ras_cancel_count(ras_cancel_count)
  );

  // Per-core L1 TLBs
  genvar core;
  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core
      localparam ITLB = 2 * core;
      localparam DTLB = 2 * core + 1;
      localparam FPORT = 3 * core;
      localparam DPORT = 3 * core + 1;
      localparam [CORE_W-1:0] CORE_NUM = core;

      wire [2*ACC_W-1:0] dtlb_req_acc;

      assign dtlb_req_acc[0+:ACC_W] = lk_req_write[DPORT] ? ACC_STORE : ACC_LOAD;
      assign dtlb_req_acc[ACC_W+:ACC_W] = lk_req_write[DPORT+1] ? ACC_STORE : ACC_LOAD;

      pst_l1tlb #(
          .ENTRIES  (ITLB_ENTRIES),
          .NUM_PORTS(1),
          .IS_ITLB  (1)
      ) u_itlb (
          .clk(clk),
          .rst_n(rst_n),
          .core_id(CORE_NUM),
          .csr_ctx(csr_core_ctx[core*CTX_W+:CTX_W]),
          .lk_req_valid(lk_req_valid[FPORT]),
          .lk_req_ready(lk_req_ready[FPORT]),
          .lk_req_id(lk_req_id[FPORT*LK_ID_W+:LK_ID_W]),
          .lk_req_va(lk_req_va[FPORT*VA_W+:VA_W]),
          .lk_req_acc(ACC_FETCH),
          .lk_req_user(lk_req_user[FPORT]),
          .lk_rsp_valid(lk_rsp_valid[FPORT]),
          .lk_rsp_id(lk_rsp_id[FPORT*LK_ID_W+:LK_ID_W]),
          .lk_rsp_status(lk_rsp_status[FPORT*STATUS_W+:STATUS_W]),
          .lk_rsp_pa(lk_rsp_pa[FPORT*PA_W+:PA_W]),
          .lk_rsp_size(lk_rsp_size[FPORT*SIZE_W+:SIZE_W]),
          .lk_rsp_memtype(lk_rsp_memtype[FPORT*MT_W+:MT_W]),
          .lk_rsp_perm(lk_rsp_perm[FPORT*PERM_W+:PERM_W]),
          .lk_rsp_fault_stage(lk_rsp_fault_stage[FPORT]),
          .lk_rsp_fault_level(lk_rsp_fault_level[FPORT*2+:2]),
          .lk_rsp_fault_cause(lk_rsp_fault_cause[FPORT*CAUSE_W+:CAUSE_W]),
          .lk_rsp_fault_table(lk_rsp_fault_table[FPORT]),
          .lk_rsp_fault_gva(lk_rsp_fault_gva[FPORT*VA_W+:VA_W]),
          .lk_rsp_fault_ipa(lk_rsp_fault_ipa[FPORT*PA_W+:PA_W]),
          .mreq_valid(l1_mreq_valid[ITLB]),
          .mreq_ready(xbar_mreq_ready[ITLB]),
          .mreq(l1_mreq[ITLB*MREQ_W+:MREQ_W]),
          .notice_valid(xbar_notice_valid[ITLB]),
          .notice_mqid(xbar_notice_mqid[ITLB*MQ_ID_W+:MQ_ID_W]),
          .fill_valid(xbar_fill_valid[ITLB]),
          .fill_mqid(xbar_fill_mqid[ITLB*MQ_ID_W+:MQ_ID_W]),
          .fill_rec(xbar_fill_rec[ITLB*RREC_W+:RREC_W]),
          .sdn_bc_valid(sdn_bc_valid),
          .sdn_bc_desc(sdn_bc_desc),
          .sdn_bc_epoch(sdn_bc_epoch),
          .sdn_bc_first(sdn_bc_first),
          .sdn_bc_last(sdn_bc_last),
          .sdn_bc_single(sdn_bc_single),
          .inv_ack(l1_inv_ack[ITLB]),
          .old_fill(l1_old_fill[ITLB]),
          .ras_valid(l1_ras_valid[ITLB]),
          .ras_event(l1_ras_event[ITLB*RASE_W+:RASE_W]),
          .ras_count(l1_ras_count[ITLB*RAS_NUM_W+:RAS_NUM_W]),
          .flush_valid(lk_flush_valid[core]),
          .flush_ports(lk_flush_ports[FPORT]),
          .mq_orphan(l1_mq_orphan[ITLB*MQ_ENTRIES+:MQ_ENTRIES])
      );

      pst_l1tlb #(
          .ENTRIES  (DTLB_ENTRIES),
          .NUM_PORTS(2),
          .IS_ITLB  (0)
      ) u_dtlb (
          .clk(clk),
          .rst_n(rst_n),
          .core_id(CORE_NUM),
          .csr_ctx(csr_core_ctx[core*CTX_W+:CTX_W]),
          .lk_req_valid(lk_req_valid[DPORT+:2]),
          .lk_req_ready(lk_req_ready[DPORT+:2]),
          .lk_req_id(lk_req_id[DPORT*LK_ID_W+:2*LK_ID_W]),
          .lk_req_va(lk_req_va[DPORT*VA_W+:2*VA_W]),
          .lk_req_acc(dtlb_req_acc),
          .lk_req_user(lk_req_user[DPORT+:2]),
          .lk_rsp_valid(lk_rsp_valid[DPORT+:2]),
          .lk_rsp_id(lk_rsp_id[DPORT*LK_ID_W+:2*LK_ID_W]),
          .lk_rsp_status(lk_rsp_status[DPORT*STATUS_W+:2*STATUS_W]),
          .lk_rsp_pa(lk_rsp_pa[DPORT*PA_W+:2*PA_W]),
          .lk_rsp_size(lk_rsp_size[DPORT*SIZE_W+:2*SIZE_W]),
          .lk_rsp_memtype(lk_rsp_memtype[DPORT*MT_W+:2*MT_W]),
          .lk_rsp_perm(lk_rsp_perm[DPORT*PERM_W+:2*PERM_W]),
          .lk_rsp_fault_stage(lk_rsp_fault_stage[DPORT+:2]),
          .lk_rsp_fault_level(lk_rsp_fault_level[DPORT*2+:4]),
          .lk_rsp_fault_cause(lk_rsp_fault_cause[DPORT*CAUSE_W+:2*CAUSE_W]),
          .lk_rsp_fault_table(lk_rsp_fault_table[DPORT+:2]),
          .lk_rsp_fault_gva(lk_rsp_fault_gva[DPORT*VA_W+:2*VA_W]),
          .lk_rsp_fault_ipa(lk_rsp_fault_ipa[DPORT*PA_W+:2*PA_W]),
          .mreq_valid(l1_mreq_valid[DTLB]),
          .mreq_ready(xbar_mreq_ready[DTLB]),
          .mreq(l1_mreq[DTLB*MREQ_W+:MREQ_W]),
          .notice_valid(xbar_notice_valid[DTLB]),
          .notice_mqid(xbar_notice_mqid[DTLB*MQ_ID_W+:MQ_ID_W]),
          .fill_valid(xbar_fill_valid[DTLB]),
          .fill_mqid(xbar_fill_mqid[DTLB*MQ_ID_W+:MQ_ID_W]),
          .fill_rec(xbar_fill_rec[DTLB*RREC_W+:RREC_W]),
          .sdn_bc_valid(sdn_bc_valid),
          .sdn_bc_desc(sdn_bc_desc),
          .sdn_bc_epoch(sdn_bc_epoch),
          .sdn_bc_first(sdn_bc_first),
          .sdn_bc_last(sdn_bc_last),
          .sdn_bc_single(sdn_bc_single),
          .inv_ack(l1_inv_ack[DTLB]),
          .old_fill(l1_old_fill[DTLB]),
          .ras_valid(l1_ras_valid[DTLB]),
          .ras_event(l1_ras_event[DTLB*RASE_W+:RASE_W]),
          .ras_count(l1_ras_count[DTLB*RAS_NUM_W+:RAS_NUM_W]),
          .flush_valid(lk_flush_valid[core]),
          .flush_ports(lk_flush_ports[DPORT+:2]),
          .mq_orphan(l1_mq_orphan[DTLB*MQ_ENTRIES+:MQ_ENTRIES])
      );
    end
  endgenerate

  // Miss crossbar
  pst_xbar #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) u_xbar (
      .clk(clk),
      .rst_n(rst_n),
      .l1_mreq_valid(l1_mreq_valid),
      .l1_mreq_ready(xbar_mreq_ready),
      .l1_mreq(l1_mreq),
      .sreq_valid(xbar_sreq_valid),
      .sreq(xbar_sreq),
      .sreq_credit(slice_sreq_credit),
      .ret_pre_valid(slice_ret_pre_valid),
      .ret_pre_dest(slice_ret_pre_dest),
      .ret_pre_mqid(slice_ret_pre_mqid),
      .ret_valid(slice_ret_valid),
      .ret_dest(slice_ret_dest),
      .ret_mqid(slice_ret_mqid),
      .ret_rec(slice_ret_rec),
      .ret_credit(xbar_ret_credit),
      .notice_valid(xbar_notice_valid),
      .notice_mqid(xbar_notice_mqid),
      .fill_valid(xbar_fill_valid),
      .fill_mqid(xbar_fill_mqid),
      .fill_rec(xbar_fill_rec),
      .sdn_epoch(sdn_epoch),
      .sdn_bc_valid(sdn_bc_valid),
      .old_fill(xbar_old_fill)
  );

  // L2 slices
  genvar slice;
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_slice
      localparam [SLICE_ID_W-1:0] SLICE_NUMBER = slice;

      pst_l2slice #(
          .NUM_CORES(NUM_CORES)
      ) u_l2slice (
          .clk(clk),
          .rst_n(rst_n),
          .slice_id(SLICE_NUMBER),
          .sreq_valid(xbar_sreq_valid[slice]),
          .sreq(xbar_sreq[slice*SREQ_W+:SREQ_W]),
          .sreq_credit(slice_sreq_credit[slice]),
          .ret_pre_valid(slice_ret_pre_valid[slice]),
          .ret_pre_dest(slice_ret_pre_dest[slice*TLB_ID_W+:TLB_ID_W]),
          .ret_pre_mqid(slice_ret_pre_mqid[slice*MQ_ID_W+:MQ_ID_W]),
          .ret_valid(slice_ret_valid[slice]),
          .ret_dest(slice_ret_dest[slice*TLB_ID_W+:TLB_ID_W]),
          .ret_mqid(slice_ret_mqid[slice*MQ_ID_W+:MQ_ID_W]),
          .ret_rec(slice_ret_rec[slice*RREC_W+:RREC_W]),
          .ret_credit(xbar_ret_credit[slice]),
          .wreq_valid(slice_wreq_valid[slice]),
          .wreq_ready(walk_wreq_ready[slice]),
          .wreq(slice_wreq[slice*WREQ_W+:WREQ_W]),
          .wrsp_valid(walk_wrsp_valid[slice]),
          .wrsp_mshr(walk_wrsp_mshr),
          .wrsp_rec(walk_wrsp_rec),
          .sdn_bc_valid(sdn_bc_valid),
          .sdn_bc_desc(sdn_bc_desc),
          .sdn_bc_epoch(sdn_bc_epoch),
          .sdn_bc_first(sdn_bc_first),
          .sdn_bc_last(sdn_bc_last),
          .sdn_bc_single(sdn_bc_single),
          .inv_ack(slice_inv_ack[slice]),
          .old_fill(slice_old_fill[slice]),
          .csr_scrub_en(csr_scrub_en),
          .csr_scrub_interval(csr_scrub_interval),
          .ras_valid(slice_ras_valid[slice]),
          .ras_event(slice_ras_event[slice*RASE_W+:RASE_W]),
          .ras_count(slice_ras_count[slice*RAS_NUM_W+:RAS_NUM_W]),
          .l1_orphan(l1_mq_orphan),
          .wcancel(slice_wcancel[slice*MSHR_SLOTS+:MSHR_SLOTS])
      );
    end
  endgenerate

  // Walk contexts
  pst_walk #(
      .NUM_SLICES (NUM_SLICES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .wreq_valid(slice_wreq_valid),
      .wreq_ready(walk_wreq_ready),
      .wreq(slice_wreq),
      .wrsp_valid(walk_wrsp_valid),
      .wrsp_mshr(walk_wrsp_mshr),
      .wrsp_rec(walk_wrsp_rec),
      .s1_lk_valid(walk_s1_lk_valid),
      .s1_lk_key(walk_s1_lk_key),
      .s1_rsp(pwc_s1_rsp),
      .s2_lk_valid(walk_s2_lk_valid),
      .s2_lk_vmid(walk_s2_lk_vmid),
      .s2_lk_ipa(walk_s2_lk_ipa),
      .s2_rsp(pwc_s2_rsp),
      .s1_fill_valid(walk_s1_fill_valid),
      .s1_fill(walk_s1_fill),
      .s1_fill_epoch(walk_s1_fill_epoch),
      .s2wc_fill_valid(walk_s2wc_fill_valid),
      .s2wc_fill(walk_s2wc_fill),
      .s2wc_fill_epoch(walk_s2wc_fill_epoch),
      .ntlb_fill_valid(walk_ntlb_fill_valid),
      .ntlb_fill(walk_ntlb_fill),
      .ntlb_fill_epoch(walk_ntlb_fill_epoch),
      .rd_valid(walk_rd_valid),
      .rd_ready(axi_rd_ready),
      .rd_ctx(walk_rd_ctx),
      .rd_addr(walk_rd_addr),
      .rd_rsp_valid(axi_rd_rsp_valid),
      .rd_rsp_ctx(axi_rd_rsp_ctx),
      .rd_rsp_data(axi_rd_rsp_data),
      .rd_rsp_poison(axi_rd_rsp_poison),
      .cancel_valid(walk_cancel_valid),
      .cancel_ctx(walk_cancel_ctx),
      .ad_valid(walk_ad_valid),
      .ad_ready(ad_walk_ready),
      .ad_ctx(walk_ad_ctx),
      .ad_addr(walk_ad_addr),
      .ad_expect(walk_ad_expect),
      .ad_set(walk_ad_set),
      .ad_host(walk_ad_host),
      .ad_rsp_valid(ad_rsp_valid),
      .ad_rsp_ctx(ad_rsp_ctx),
      .ad_rsp_status(ad_rsp_status),
      .stale(walk_stale),
      .sdn_bc_valid(sdn_bc_valid),
      .sdn_bc_desc(sdn_bc_desc),
      .sdn_bc_epoch(sdn_bc_epoch),
      .sdn_bc_first(sdn_bc_first),
      .sdn_bc_last(sdn_bc_last),
      .sdn_bc_single(sdn_bc_single),
      .inv_ack(walk_inv_ack),
      .old_fill(walk_old_fill),
      .csr_walk_timeout(csr_walk_timeout),
      .ras_valid(walk_ras_valid),
      .ras_event(walk_ras_event),
      .wcancel(slice_wcancel),
      .cancel_count(walk_cancel_count)
  );

  // Walk caches
  pst_pwc u_pwc (
      .clk(clk),
      .rst_n(rst_n),
      .s1_lk_valid(walk_s1_lk_valid),
      .s1_lk_key(walk_s1_lk_key),
      .s1_rsp(pwc_s1_rsp),
      .s2_lk_valid(walk_s2_lk_valid),
      .s2_lk_vmid(walk_s2_lk_vmid),
      .s2_lk_ipa(walk_s2_lk_ipa),
      .s2_rsp(pwc_s2_rsp),
      .s1_fill_valid(walk_s1_fill_valid),
      .s1_fill(walk_s1_fill),
      .s1_fill_epoch(walk_s1_fill_epoch),
      .s2wc_fill_valid(walk_s2wc_fill_valid),
      .s2wc_fill(walk_s2wc_fill),
      .s2wc_fill_epoch(walk_s2wc_fill_epoch),
      .ntlb_fill_valid(walk_ntlb_fill_valid),
      .ntlb_fill(walk_ntlb_fill),
      .ntlb_fill_epoch(walk_ntlb_fill_epoch),
      .sdn_bc_valid(sdn_bc_valid),
      .sdn_bc_desc(sdn_bc_desc),
      .sdn_bc_epoch(sdn_bc_epoch),
      .sdn_bc_first(sdn_bc_first),
      .sdn_bc_last(sdn_bc_last),
      .sdn_bc_single(sdn_bc_single),
      .inv_ack(pwc_inv_ack),
      .ras_valid(pwc_ras_valid),
      .ras_event(pwc_ras_event),
      .ras_count(pwc_ras_count)
  );

  // Accessed and dirty updates
  pst_adupd #(
      .NUM_WALKERS(NUM_WALKERS)
  ) u_adupd (
      .clk(clk),
      .rst_n(rst_n),
      .walk_valid(walk_ad_valid),
      .walk_ready(ad_walk_ready),
      .walk_ctx(walk_ad_ctx),
      .walk_addr(walk_ad_addr),
      .walk_expect(walk_ad_expect),
      .walk_set(walk_ad_set),
      .walk_host(walk_ad_host),
      .rsp_valid(ad_rsp_valid),
      .rsp_ctx(ad_rsp_ctx),
      .rsp_status(ad_rsp_status),
      .walk_stale(walk_stale),
      .cancel_valid(walk_cancel_valid),
      .cancel_ctx(walk_cancel_ctx),
      .csr_retry_limit(csr_retry_limit),
      .xrd_valid(ad_xrd_valid),
      .xrd_ready(axi_xrd_ready),
      .xrd_ctx(ad_xrd_ctx),
      .xrd_addr(ad_xrd_addr),
      .xrd_rsp_valid(axi_xrd_rsp_valid),
      .xrd_rsp_ctx(axi_xrd_rsp_ctx),
      .xrd_rsp_data(axi_xrd_rsp_data),
      .xrd_rsp_resp(axi_xrd_rsp_resp),
      .xwr_valid(ad_xwr_valid),
      .xwr_ready(axi_xwr_ready),
      .xwr_ctx(ad_xwr_ctx),
      .xwr_addr(ad_xwr_addr),
      .xwr_data(ad_xwr_data),
      .xwr_rsp_valid(axi_xwr_rsp_valid),
      .xwr_rsp_ctx(axi_xwr_rsp_ctx),
      .xwr_rsp_resp(axi_xwr_rsp_resp),
      .xrel_valid(ad_xrel_valid),
      .xrel_ctx(ad_xrel_ctx)
  );

  // Walker memory port
  pst_axi u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(walk_rd_valid),
      .rd_ready(axi_rd_ready),
      .rd_ctx(walk_rd_ctx),
      .rd_addr(walk_rd_addr),
      .rd_rsp_valid(axi_rd_rsp_valid),
      .rd_rsp_ctx(axi_rd_rsp_ctx),
      .rd_rsp_data(axi_rd_rsp_data),
      .rd_rsp_poison(axi_rd_rsp_poison),
      .cancel_valid(walk_cancel_valid),
      .cancel_ctx(walk_cancel_ctx),
      .xrd_valid(ad_xrd_valid),
      .xrd_ready(axi_xrd_ready),
      .xrd_ctx(ad_xrd_ctx),
      .xrd_addr(ad_xrd_addr),
      .xrd_rsp_valid(axi_xrd_rsp_valid),
      .xrd_rsp_ctx(axi_xrd_rsp_ctx),
      .xrd_rsp_data(axi_xrd_rsp_data),
      .xrd_rsp_resp(axi_xrd_rsp_resp),
      .xwr_valid(ad_xwr_valid),
      .xwr_ready(axi_xwr_ready),
      .xwr_ctx(ad_xwr_ctx),
      .xwr_addr(ad_xwr_addr),
      .xwr_data(ad_xwr_data),
      .xwr_rsp_valid(axi_xwr_rsp_valid),
      .xwr_rsp_ctx(axi_xwr_rsp_ctx),
      .xwr_rsp_resp(axi_xwr_rsp_resp),
      .xrel_valid(ad_xrel_valid),
      .xrel_ctx(ad_xrel_ctx),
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
      .m_axi_bready(m_axi_bready)
  );

  // Shootdown
  pst_sdn #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) u_sdn (
      .clk(clk),
      .rst_n(rst_n),
      .inv_req_valid(inv_req_valid),
      .inv_req_ready(inv_req_ready),
      .inv_req_type(inv_req_type),
      .inv_req_addr(inv_req_addr),
      .inv_req_tagid(inv_req_tagid),
      .inv_req_vmid(inv_req_vmid),
      .inv_done(inv_done),
      .bc_valid(sdn_bc_valid),
      .bc_desc(sdn_bc_desc),
      .bc_epoch(sdn_bc_epoch),
      .bc_first(sdn_bc_first),
      .bc_last(sdn_bc_last),
      .bc_single(sdn_bc_single),
      .epoch(sdn_epoch),
      .l1_inv_ack(l1_inv_ack),
      .slice_inv_ack(slice_inv_ack),
      .pwc_inv_ack(pwc_inv_ack),
      .walk_inv_ack(walk_inv_ack),
      .l1_old_fill(l1_old_fill),
      .xbar_old_fill(xbar_old_fill),
      .slice_old_fill(slice_old_fill),
      .walk_old_fill(walk_old_fill),
      .ras_valid(sdn_ras_valid),
      .ras_event(sdn_ras_event)
  );

  // Error collection
  pst_ras #(
      .NUM_CORES (NUM_CORES),
      .NUM_SLICES(NUM_SLICES)
  ) u_ras (
      .clk(clk),
      .rst_n(rst_n),
      .l1_valid(l1_ras_valid),
      .l1_event(l1_ras_event),
      .l1_count(l1_ras_count),
      .slice_valid(slice_ras_valid),
      .slice_event(slice_ras_event),
      .slice_count(slice_ras_count),
      .pwc_valid(pwc_ras_valid),
      .pwc_event(pwc_ras_event),
      .pwc_count(pwc_ras_count),
      .walk_valid(walk_ras_valid),
      .walk_event(walk_ras_event),
      .csr_valid(csr_ras_valid),
      .csr_event(csr_ras_event),
      .sdn_valid(sdn_ras_valid),
      .sdn_event(sdn_ras_event),
      .walk_cancel(walk_cancel_count),
      .csr_irq_enable(csr_irq_enable),
      .csr_irq_clear(csr_irq_clear),
      .csr_log_clear(csr_log_clear),
      .csr_count_clear(csr_count_clear),
      .csr_cancel_clear(csr_cancel_clear),
      .irq_status(ras_irq_status),
      .log_valid(ras_log_valid),
      .log_overflow(ras_log_overflow),
      .log_class(ras_log_class),
      .log_src(ras_log_src),
      .log_core(ras_log_core),
      .log_addr(ras_log_addr),
      .counts(ras_counts),
      .cancel_count(ras_cancel_count),
      .err_irq(err_irq)
  );

endmodule
