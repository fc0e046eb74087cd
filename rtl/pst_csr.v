// Penstemon-TLB register block

module pst_csr (
    clk,
    rst_n,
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
    csr_core_ctx,
    csr_walk_timeout,
    csr_retry_limit,
    csr_scrub_interval,
    csr_scrub_en,
    csr_irq_enable,
    csr_irq_clear,
    csr_log_clear,
    csr_count_clear,
    csr_cancel_clear,
    csr_ras_valid,
    csr_ras_event,
    ras_irq_status,
    ras_log_valid,
    ras_log_overflow,
    ras_log_class,
    ras_log_src,
    ras_log_core,
    ras_log_addr,
    ras_counts,
    ras_cancel_count
);

  parameter NUM_CORES = 8;
  parameter NUM_SLICES = 4;
  parameter NUM_WALKERS = 8;

  `include "pst_defs.vh"
  `include "pst_csr_map.vh"

  localparam ROOT_LO_W = 32 - PAGE_SHIFT;
  localparam ROOT_HI_W = PN_W - ROOT_LO_W;
  localparam [5:0] CORE_BASE_BLOCK = REG_CORE_BASE[11:6];

  input clk;
  input rst_n;
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [11:0] apb_paddr;
  input [31:0] apb_pwdata;
  input [3:0] apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the privilege bit of PPROT is checked
  input [2:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output [31:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;
  output [NUM_CORES*CTX_W-1:0] csr_core_ctx;
  output [CSR_TIMEOUT_W-1:0] csr_walk_timeout;
  output [CSR_RETRY_W-1:0] csr_retry_limit;
  output [CSR_SCRUB_W-1:0] csr_scrub_interval;
  output csr_scrub_en;
  output [RAS_NUM_CLASSES-1:0] csr_irq_enable;
  output [RAS_NUM_CLASSES-1:0] csr_irq_clear;
  output csr_log_clear;
  output [RAS_NUM_CLASSES-1:0] csr_count_clear;
  output csr_cancel_clear;
  output csr_ras_valid;
  output [RASE_W-1:0] csr_ras_event;
  input [RAS_NUM_CLASSES-1:0] ras_irq_status;
  input ras_log_valid;
  input ras_log_overflow;
  input [RAS_CLASS_W-1:0] ras_log_class;
  input [RAS_SRC_W-1:0] ras_log_src;
  input [CORE_W-1:0] ras_log_core;
  input [PA_W-1:0] ras_log_addr;
  input [RAS_NUM_CLASSES*RAS_CNT_W-1:0] ras_counts;
  input [RAS_CNT_W-1:0] ras_cancel_count;

  // Global registers
  reg csr_ready_q;
  reg csr_scrub_en_q;
  reg [CSR_TIMEOUT_W-1:0] csr_walk_timeout_q;
  reg [CSR_RETRY_W-1:0] csr_retry_limit_q;
  reg [CSR_SCRUB_W-1:0] csr_scrub_interval_q;
  reg [RAS_NUM_CLASSES-1:0] csr_irq_enable_q;

  // Pulses to the error collector
  reg [RAS_NUM_CLASSES-1:0] csr_irq_clear_q;
  reg csr_log_clear_q;
  reg [RAS_NUM_CLASSES-1:0] csr_count_clear_q;
  reg csr_cancel_clear_q;
  reg csr_ras_valid_q;
  reg [RASE_W-1:0] csr_ras_event_q;

  wire csr_access_s0;
  wire [5:0] csr_offset_s0;
  wire csr_global_s0;
  wire [31:0] csr_wdata_s0;

  // Global address decode
  wire csr_hit_id_s0;
  wire csr_hit_config_s0;
  wire csr_hit_ctrl_s0;
  wire csr_hit_timeout_s0;
  wire csr_hit_retry_s0;
  wire csr_hit_scrub_s0;
  wire csr_hit_irq_status_s0;
  wire csr_hit_irq_enable_s0;
  wire csr_hit_log_info_s0;
  wire csr_hit_log_lo_s0;
  wire csr_hit_log_hi_s0;
  wire csr_hit_log_clear_s0;
  wire csr_hit_count_s0;
  wire [RAS_NUM_CLASSES-1:0] csr_count_sel_s0;
  wire csr_hit_cancel_s0;

  // Per-core decode
  reg [NUM_CORES-1:0] csr_core_sel_s0;
  wire csr_hit_core_s0;
  wire csr_hit_mode_s0;
  wire csr_hit_vmid_s0;
  wire csr_hit_pcid_s0;
  wire csr_hit_asid_s0;
  wire csr_hit_groot_lo_s0;
  wire csr_hit_groot_hi_s0;
  wire csr_hit_hroot_lo_s0;
  wire csr_hit_hroot_hi_s0;
  wire csr_hit_s2root_lo_s0;
  wire csr_hit_s2root_hi_s0;
  wire csr_hit_commit_s0;
  wire csr_hit_root_lo_s0;
  wire csr_hit_root_hi_s0;

  wire csr_mapped_s0;
  wire csr_read_only_s0;
  reg csr_bad_value_s0;
  wire csr_error_s0;
  wire csr_write_s0;
  wire csr_read_s0;

  reg [31:0] csr_global_rdata_s0;
  reg [31:0] csr_core_rdata_s0;
  wire [NUM_CORES*32-1:0] csr_core_rdata_all_s0;

  integer core;
  integer class_index;

  // Decode the access phase
  assign csr_access_s0 = apb_psel && apb_penable && csr_ready_q;
  assign csr_offset_s0 = apb_paddr[5:0];
  assign csr_global_s0 = (apb_paddr[11:8] == 4'h0) && (apb_paddr[1:0] == 2'b00);
  assign csr_wdata_s0 = apb_pwdata;

  assign csr_hit_id_s0 = csr_global_s0 && (apb_paddr == REG_ID);
  assign csr_hit_config_s0 = csr_global_s0 && (apb_paddr == REG_CONFIG);
  assign csr_hit_ctrl_s0 = csr_global_s0 && (apb_paddr == REG_CTRL);
  assign csr_hit_timeout_s0 = csr_global_s0 && (apb_paddr == REG_WALK_TIMEOUT);
  assign csr_hit_retry_s0 = csr_global_s0 && (apb_paddr == REG_RETRY_LIMIT);
  assign csr_hit_scrub_s0 = csr_global_s0 && (apb_paddr == REG_SCRUB_INTERVAL);
  assign csr_hit_irq_status_s0 = csr_global_s0 && (apb_paddr == REG_IRQ_STATUS);
  assign csr_hit_irq_enable_s0 = csr_global_s0 && (apb_paddr == REG_IRQ_ENABLE);
  assign csr_hit_log_info_s0 = csr_global_s0 && (apb_paddr == REG_ERRLOG_INFO);
  assign csr_hit_log_lo_s0 = csr_global_s0 && (apb_paddr == REG_ERRLOG_ADDR_LO);
  assign csr_hit_log_hi_s0 = csr_global_s0 && (apb_paddr == REG_ERRLOG_ADDR_HI);
  assign csr_hit_log_clear_s0 = csr_global_s0 && (apb_paddr == REG_ERRLOG_CLEAR);
  assign csr_hit_count_s0 = csr_global_s0 && (apb_paddr[7:5] == REG_COUNT_BASE[7:5]);
  assign csr_hit_cancel_s0 = csr_global_s0 && (apb_paddr == REG_CANCEL_COUNT);

  genvar class_gen;
  generate
    for (class_gen = 0; class_gen < RAS_NUM_CLASSES; class_gen = class_gen + 1) begin : g_count_sel
      assign csr_count_sel_s0[class_gen] = csr_hit_count_s0 && (apb_paddr[4:2] == class_gen);
    end
  endgenerate

  // Select the core block
  genvar sel_gen;
  generate
    for (sel_gen = 0; sel_gen < NUM_CORES; sel_gen = sel_gen + 1) begin : g_core_sel
      localparam [5:0] BLOCK = CORE_BASE_BLOCK + sel_gen;
      always @* begin
        csr_core_sel_s0[sel_gen] = (apb_paddr[11:6] == BLOCK) && (apb_paddr[1:0] == 2'b00);
      end
    end
  endgenerate

  assign csr_hit_core_s0 = |csr_core_sel_s0;
  assign csr_hit_mode_s0 = csr_hit_core_s0 && (csr_offset_s0 == CORE_MODE);
  assign csr_hit_vmid_s0 = csr_hit_core_s0 && (csr_offset_s0 == CORE_VMID);
  assign csr_hit_pcid_s0 = csr_hit_core_s0 && (csr_offset_s0 == CORE_PCID);
  assign csr_hit_asid_s0 = csr_hit_core_s0 && (csr_offset_s0 == CORE_ASID);
  assign csr_hit_groot_lo_s0 = csr_hit_core_s0 && (csr_offset_s0 == CORE_GROOT_LO);
  assign csr_hit_groot_hi_s0 = csr_hit_core_s0 && (csr_offset_s0 == CORE_GROOT_HI);
  assign csr_hit_hroot_lo_s0 = csr_hit_core_s0 && (csr_offset_s0 == CORE_HROOT_LO);
  assign csr_hit_hroot_hi_s0 = csr_hit_core_s0 && (csr_offset_s0 == CORE_HROOT_HI);
  assign csr_hit_s2root_lo_s0 = csr_hit_core_s0 && (csr_offset_s0 == CORE_S2ROOT_LO);
  assign csr_hit_s2root_hi_s0 = csr_hit_core_s0 && (csr_offset_s0 == CORE_S2ROOT_HI);
  assign csr_hit_commit_s0 = csr_hit_core_s0 && (csr_offset_s0 == CORE_COMMIT);
  assign csr_hit_root_lo_s0 = csr_hit_groot_lo_s0 || csr_hit_hroot_lo_s0 || csr_hit_s2root_lo_s0;
  assign csr_hit_root_hi_s0 = csr_hit_groot_hi_s0 || csr_hit_hroot_hi_s0 || csr_hit_s2root_hi_s0;

  // Classify the access
  assign csr_mapped_s0 = csr_hit_id_s0 || csr_hit_config_s0 || csr_hit_ctrl_s0 ||
      csr_hit_timeout_s0 || csr_hit_retry_s0 || csr_hit_scrub_s0 || csr_hit_irq_status_s0 ||
      csr_hit_irq_enable_s0 || csr_hit_log_info_s0 || csr_hit_log_lo_s0 || csr_hit_log_hi_s0 ||
      csr_hit_log_clear_s0 || csr_hit_count_s0 || csr_hit_cancel_s0 || csr_hit_mode_s0 ||
      csr_hit_vmid_s0 || csr_hit_pcid_s0 || csr_hit_asid_s0 || csr_hit_root_lo_s0 ||
      csr_hit_root_hi_s0 || csr_hit_commit_s0;

  assign csr_read_only_s0 = csr_hit_id_s0 || csr_hit_config_s0 || csr_hit_log_info_s0 ||
      csr_hit_log_lo_s0 || csr_hit_log_hi_s0;

  // Check reserved bits and values of a write
  // A counter clears on any write, so its write data is never checked.
  always @* begin
    csr_bad_value_s0 = 1'b0;
    if (csr_hit_ctrl_s0) csr_bad_value_s0 = |csr_wdata_s0[31:1];
    if (csr_hit_timeout_s0) csr_bad_value_s0 = |csr_wdata_s0[31:CSR_TIMEOUT_W];
    if (csr_hit_retry_s0) csr_bad_value_s0 = |csr_wdata_s0[31:CSR_RETRY_W];
    if (csr_hit_scrub_s0) begin
      csr_bad_value_s0 = (|csr_wdata_s0[31:CSR_SCRUB_W]) ||
          (csr_wdata_s0[CSR_SCRUB_W-1:0] == {CSR_SCRUB_W{1'b0}});
    end
    if (csr_hit_irq_status_s0 || csr_hit_irq_enable_s0) begin
      csr_bad_value_s0 = |csr_wdata_s0[31:RAS_NUM_CLASSES];
    end
    if (csr_hit_log_clear_s0 || csr_hit_commit_s0) csr_bad_value_s0 = |csr_wdata_s0[31:1];
    if (csr_hit_mode_s0) begin
      csr_bad_value_s0 = (|csr_wdata_s0[31:MODE_W]) || (csr_wdata_s0[MODE_W-1:0] == MODE_RSVD);
    end
    if (csr_hit_vmid_s0) csr_bad_value_s0 = |csr_wdata_s0[31:VMID_W];
    if (csr_hit_pcid_s0 || csr_hit_asid_s0) csr_bad_value_s0 = |csr_wdata_s0[31:TAGID_W];
    if (csr_hit_root_lo_s0) csr_bad_value_s0 = |csr_wdata_s0[PAGE_SHIFT-1:0];
    if (csr_hit_root_hi_s0) csr_bad_value_s0 = |csr_wdata_s0[31:ROOT_HI_W];
  end

  assign csr_error_s0 = csr_access_s0 && (!csr_mapped_s0 || !apb_pprot[0] ||
      (apb_pwrite && (csr_read_only_s0 || (apb_pstrb != 4'hF) || csr_bad_value_s0)));
  assign csr_write_s0 = csr_access_s0 && apb_pwrite && !csr_error_s0;
  assign csr_read_s0 = csr_access_s0 && !apb_pwrite && !csr_error_s0;

  // Read global registers
  always @* begin
    csr_global_rdata_s0 = 32'd0;
    if (csr_hit_id_s0) csr_global_rdata_s0 = PST_ID_VALUE;
    if (csr_hit_config_s0) begin
      csr_global_rdata_s0[CONFIG_CORES_LSB+:8]   = NUM_CORES[7:0];
      csr_global_rdata_s0[CONFIG_SLICES_LSB+:8]  = NUM_SLICES[7:0];
      csr_global_rdata_s0[CONFIG_WALKERS_LSB+:8] = NUM_WALKERS[7:0];
    end
    if (csr_hit_ctrl_s0) csr_global_rdata_s0[CTRL_SCRUB_EN] = csr_scrub_en_q;
    if (csr_hit_timeout_s0) csr_global_rdata_s0[CSR_TIMEOUT_W-1:0] = csr_walk_timeout_q;
    if (csr_hit_retry_s0) csr_global_rdata_s0[CSR_RETRY_W-1:0] = csr_retry_limit_q;
    if (csr_hit_scrub_s0) csr_global_rdata_s0[CSR_SCRUB_W-1:0] = csr_scrub_interval_q;
    if (csr_hit_irq_status_s0) csr_global_rdata_s0[RAS_NUM_CLASSES-1:0] = ras_irq_status;
    if (csr_hit_irq_enable_s0) csr_global_rdata_s0[RAS_NUM_CLASSES-1:0] = csr_irq_enable_q;
    if (csr_hit_log_info_s0) begin
      csr_global_rdata_s0[ERRLOG_VALID] = ras_log_valid;
      csr_global_rdata_s0[ERRLOG_OVERFLOW] = ras_log_overflow;
      csr_global_rdata_s0[ERRLOG_CLASS_LSB+:RAS_CLASS_W] = ras_log_class;
      csr_global_rdata_s0[ERRLOG_SRC_LSB+:RAS_SRC_W] = ras_log_src;
      csr_global_rdata_s0[ERRLOG_CORE_LSB+:CORE_W] = ras_log_core;
    end
    if (csr_hit_log_lo_s0) csr_global_rdata_s0 = ras_log_addr[31:0];
    if (csr_hit_log_hi_s0) csr_global_rdata_s0[PA_W-33:0] = ras_log_addr[PA_W-1:32];
    if (csr_hit_cancel_s0) csr_global_rdata_s0 = ras_cancel_count[31:0];
    for (class_index = 0; class_index < RAS_NUM_CLASSES; class_index = class_index + 1) begin
      if (csr_count_sel_s0[class_index]) begin
        csr_global_rdata_s0 = ras_counts[class_index*RAS_CNT_W+:32];
      end
    end
  end

  // Per-core context registers
  genvar core_gen;
  generate
    for (core_gen = 0; core_gen < NUM_CORES; core_gen = core_gen + 1) begin : g_core
      reg [MODE_W-1:0] mode_q;
      reg [VMID_W-1:0] vmid_q;
      reg [TAGID_W-1:0] pcid_q;
      reg [TAGID_W-1:0] asid_q;
      reg [PN_W-1:0] groot_q;
      reg [PN_W-1:0] hroot_q;
      reg [PN_W-1:0] s2root_q;
      reg [VMID_W-1:0] shadow_vmid_q;
      reg [TAGID_W-1:0] shadow_pcid_q;
      reg [TAGID_W-1:0] shadow_asid_q;
      reg [PN_W-1:0] shadow_groot_q;
      reg [PN_W-1:0] shadow_hroot_q;
      reg [PN_W-1:0] shadow_s2root_q;
      reg [31:0] rdata_s0;
      wire write_s0;
      wire host_s0;
      wire nested_s0;

      assign write_s0 = csr_write_s0 && csr_core_sel_s0[core_gen];

      // Write mode and shadows, copy shadows on commit
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mode_q <= MODE_HOST;
          vmid_q <= {VMID_W{1'b0}};
          pcid_q <= {TAGID_W{1'b0}};
          asid_q <= {TAGID_W{1'b0}};
          groot_q <= {PN_W{1'b0}};
          hroot_q <= {PN_W{1'b0}};
          s2root_q <= {PN_W{1'b0}};
          shadow_vmid_q <= {VMID_W{1'b0}};
          shadow_pcid_q <= {TAGID_W{1'b0}};
          shadow_asid_q <= {TAGID_W{1'b0}};
          shadow_groot_q <= {PN_W{1'b0}};
          shadow_hroot_q <= {PN_W{1'b0}};
          shadow_s2root_q <= {PN_W{1'b0}};
        end else if (write_s0) begin
          if (csr_hit_mode_s0) mode_q <= csr_wdata_s0[MODE_W-1:0];
          if (csr_hit_vmid_s0) shadow_vmid_q <= csr_wdata_s0[VMID_W-1:0];
          if (csr_hit_pcid_s0) shadow_pcid_q <= csr_wdata_s0[TAGID_W-1:0];
          if (csr_hit_asid_s0) shadow_asid_q <= csr_wdata_s0[TAGID_W-1:0];
          if (csr_hit_groot_lo_s0) shadow_groot_q[ROOT_LO_W-1:0] <= csr_wdata_s0[31:PAGE_SHIFT];
          if (csr_hit_groot_hi_s0) shadow_groot_q[PN_W-1:ROOT_LO_W] <= csr_wdata_s0[ROOT_HI_W-1:0];
          if (csr_hit_hroot_lo_s0) shadow_hroot_q[ROOT_LO_W-1:0] <= csr_wdata_s0[31:PAGE_SHIFT];
          if (csr_hit_hroot_hi_s0) shadow_hroot_q[PN_W-1:ROOT_LO_W] <= csr_wdata_s0[ROOT_HI_W-1:0];
          if (csr_hit_s2root_lo_s0) shadow_s2root_q[ROOT_LO_W-1:0] <= csr_wdata_s0[31:PAGE_SHIFT];
          if (csr_hit_s2root_hi_s0) begin
            shadow_s2root_q[PN_W-1:ROOT_LO_W] <= csr_wdata_s0[ROOT_HI_W-1:0];
          end
          if (csr_hit_commit_s0 && csr_wdata_s0[0]) begin
            vmid_q   <= shadow_vmid_q;
            pcid_q   <= shadow_pcid_q;
            asid_q   <= shadow_asid_q;
            groot_q  <= shadow_groot_q;
            hroot_q  <= shadow_hroot_q;
            s2root_q <= shadow_s2root_q;
          end
        end
      end

      // Read back mode and shadows
      always @* begin
        rdata_s0 = 32'd0;
        if (csr_hit_mode_s0) rdata_s0[MODE_W-1:0] = mode_q;
        if (csr_hit_vmid_s0) rdata_s0[VMID_W-1:0] = shadow_vmid_q;
        if (csr_hit_pcid_s0) rdata_s0[TAGID_W-1:0] = shadow_pcid_q;
        if (csr_hit_asid_s0) rdata_s0[TAGID_W-1:0] = shadow_asid_q;
        if (csr_hit_groot_lo_s0) rdata_s0[31:PAGE_SHIFT] = shadow_groot_q[ROOT_LO_W-1:0];
        if (csr_hit_groot_hi_s0) rdata_s0[ROOT_HI_W-1:0] = shadow_groot_q[PN_W-1:ROOT_LO_W];
        if (csr_hit_hroot_lo_s0) rdata_s0[31:PAGE_SHIFT] = shadow_hroot_q[ROOT_LO_W-1:0];
        if (csr_hit_hroot_hi_s0) rdata_s0[ROOT_HI_W-1:0] = shadow_hroot_q[PN_W-1:ROOT_LO_W];
        if (csr_hit_s2root_lo_s0) rdata_s0[31:PAGE_SHIFT] = shadow_s2root_q[ROOT_LO_W-1:0];
        if (csr_hit_s2root_hi_s0) rdata_s0[ROOT_HI_W-1:0] = shadow_s2root_q[PN_W-1:ROOT_LO_W];
      end

      assign csr_core_rdata_all_s0[core_gen*32+:32] = rdata_s0;

      // Build the active context
      // Host mode tags by ASID under VMID 0 from the host root, and only
      // nested mode carries a stage-2 root.
      assign host_s0 = (mode_q == MODE_HOST);
      assign nested_s0 = (mode_q == MODE_NESTED);
      assign csr_core_ctx[core_gen*CTX_W+CTX_MODE_LSB+:MODE_W] = mode_q;
      assign csr_core_ctx[core_gen*CTX_W+CTX_VMID_LSB+:VMID_W] = host_s0 ? {VMID_W{1'b0}} : vmid_q;
      assign csr_core_ctx[core_gen*CTX_W+CTX_TAGID_LSB+:TAGID_W] = host_s0 ? asid_q : pcid_q;
      assign csr_core_ctx[core_gen*CTX_W+CTX_S1ROOT_LSB+:PN_W] = host_s0 ? hroot_q : groot_q;
      assign csr_core_ctx[core_gen*CTX_W+CTX_S2ROOT_LSB+:PN_W] = nested_s0 ? s2root_q : {PN_W{1'b0}};
    end
  endgenerate

  // Read the selected core block
  always @* begin
    csr_core_rdata_s0 = 32'd0;
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (csr_core_sel_s0[core]) csr_core_rdata_s0 = csr_core_rdata_all_s0[core*32+:32];
    end
  end

  // Write global registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ready_q <= 1'b0;
      csr_scrub_en_q <= 1'b1;
      csr_walk_timeout_q <= RESET_WALK_TIMEOUT;
      csr_retry_limit_q <= RESET_RETRY_LIMIT;
      csr_scrub_interval_q <= RESET_SCRUB_INTERVAL;
      csr_irq_enable_q <= {RAS_NUM_CLASSES{1'b0}};
    end else begin
      csr_ready_q <= 1'b1;
      if (csr_write_s0) begin
        if (csr_hit_ctrl_s0) csr_scrub_en_q <= csr_wdata_s0[CTRL_SCRUB_EN];
        if (csr_hit_timeout_s0) csr_walk_timeout_q <= csr_wdata_s0[CSR_TIMEOUT_W-1:0];
        if (csr_hit_retry_s0) csr_retry_limit_q <= csr_wdata_s0[CSR_RETRY_W-1:0];
        if (csr_hit_scrub_s0) csr_scrub_interval_q <= csr_wdata_s0[CSR_SCRUB_W-1:0];
        if (csr_hit_irq_enable_s0) csr_irq_enable_q <= csr_wdata_s0[RAS_NUM_CLASSES-1:0];
      end
    end
  end

  // Pulse clears and report bus errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_irq_clear_q <= {RAS_NUM_CLASSES{1'b0}};
      csr_log_clear_q <= 1'b0;
      csr_count_clear_q <= {RAS_NUM_CLASSES{1'b0}};
      csr_cancel_clear_q <= 1'b0;
      csr_ras_valid_q <= 1'b0;
      csr_ras_event_q <= {RASE_W{1'b0}};
    end else begin
      csr_irq_clear_q <= (csr_write_s0 && csr_hit_irq_status_s0) ?
          csr_wdata_s0[RAS_NUM_CLASSES-1:0] : {RAS_NUM_CLASSES{1'b0}};
      csr_log_clear_q <= csr_write_s0 && csr_hit_log_clear_s0 && csr_wdata_s0[0];
      csr_count_clear_q <= csr_write_s0 ? csr_count_sel_s0 : {RAS_NUM_CLASSES{1'b0}};
      csr_cancel_clear_q <= csr_write_s0 && csr_hit_cancel_s0;
      csr_ras_valid_q <= csr_error_s0;
      if (csr_error_s0) begin
        csr_ras_event_q <= {{(PA_W - 12) {1'b0}}, apb_paddr, {CORE_W{1'b0}}, RAS_APB};
      end
    end
  end

  assign apb_pready = csr_ready_q;
  assign apb_pslverr = csr_error_s0;
  assign apb_prdata = csr_read_s0 ? (csr_global_rdata_s0 | csr_core_rdata_s0) : 32'd0;

  assign csr_walk_timeout = csr_walk_timeout_q;
  assign csr_retry_limit = csr_retry_limit_q;
  assign csr_scrub_interval = csr_scrub_interval_q;
  assign csr_scrub_en = csr_scrub_en_q;
  assign csr_irq_enable = csr_irq_enable_q;
  assign csr_irq_clear = csr_irq_clear_q;
  assign csr_log_clear = csr_log_clear_q;
  assign csr_count_clear = csr_count_clear_q;
  assign csr_cancel_clear = csr_cancel_clear_q;
  assign csr_ras_valid = csr_ras_valid_q;
  assign csr_ras_event = csr_ras_event_q;

endmodule
