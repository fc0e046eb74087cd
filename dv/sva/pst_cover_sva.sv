// Test plan cover points

module pst_cover_sva #(
    parameter NUM_CORES  = 8,
    parameter NUM_SLICES = 4
) (
    clk,
    rst_n,
    lk_req_valid,
    lk_req_ready,
    lk_req_id,
    lk_req_va,
    lk_rsp_valid,
    lk_rsp_id,
    lk_rsp_status,
    lk_rsp_size,
    lk_rsp_fault_stage,
    lk_rsp_fault_cause,
    lk_rsp_fault_table,
    inv_req_valid,
    inv_req_ready,
    inv_done,
    apb_psel,
    apb_penable,
    apb_pready,
    apb_pslverr,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rresp,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awlock,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    err_irq,
    csr_core_ctx,
    l1_mreq_valid,
    xbar_mreq_ready,
    l1_mreq,
    xbar_fill_valid,
    xbar_fill_mqid,
    xbar_fill_rec,
    sdn_bc_valid,
    sdn_bc_desc,
    sdn_bc_first,
    sdn_bc_last,
    sdn_epoch,
    l1_old_fill,
    xbar_old_fill,
    slice_old_fill,
    walk_old_fill,
    walk_wrsp_valid,
    walk_wrsp_rec
);

  `include "pst_defs.vh"

  localparam NUM_PORTS = 3 * NUM_CORES;
  localparam NUM_TLBS = 2 * NUM_CORES;
  localparam MQ_DEPTH = 1 << MQ_ID_W;
  localparam RESEND_WINDOW = 64;
  localparam MAX_PORTS = 24;

  input logic clk;
  input logic rst_n;
  input logic [NUM_PORTS-1:0] lk_req_valid;
  input logic [NUM_PORTS-1:0] lk_req_ready;
  input logic [NUM_PORTS*LK_ID_W-1:0] lk_req_id;
  input logic [NUM_PORTS*VA_W-1:0] lk_req_va;
  input logic [NUM_PORTS-1:0] lk_rsp_valid;
  input logic [NUM_PORTS*LK_ID_W-1:0] lk_rsp_id;
  input logic [NUM_PORTS*STATUS_W-1:0] lk_rsp_status;
  input logic [NUM_PORTS*SIZE_W-1:0] lk_rsp_size;
  input logic [NUM_PORTS-1:0] lk_rsp_fault_stage;
  input logic [NUM_PORTS*CAUSE_W-1:0] lk_rsp_fault_cause;
  input logic [NUM_PORTS-1:0] lk_rsp_fault_table;
  input logic [NUM_CORES-1:0] inv_req_valid;
  input logic [NUM_CORES-1:0] inv_req_ready;
  input logic [NUM_CORES-1:0] inv_done;
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pready;
  input logic apb_pslverr;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [AXI_ID_W-1:0] m_axi_awid;
  input logic m_axi_awlock;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [AXI_ID_W-1:0] m_axi_bid;
  input logic [1:0] m_axi_bresp;
  input logic err_irq;
  input logic [NUM_CORES*CTX_W-1:0] csr_core_ctx;
  input logic [NUM_TLBS-1:0] l1_mreq_valid;
  input logic [NUM_TLBS-1:0] xbar_mreq_ready;
  input logic [NUM_TLBS*MREQ_W-1:0] l1_mreq;
  input logic [NUM_TLBS-1:0] xbar_fill_valid;
  input logic [NUM_TLBS*MQ_ID_W-1:0] xbar_fill_mqid;
  input logic [NUM_TLBS*RREC_W-1:0] xbar_fill_rec;
  input logic sdn_bc_valid;
  input logic [INVD_W-1:0] sdn_bc_desc;
  input logic sdn_bc_first;
  input logic sdn_bc_last;
  input logic [EPOCH_W-1:0] sdn_epoch;
  input logic [NUM_TLBS-1:0] l1_old_fill;
  input logic xbar_old_fill;
  input logic [NUM_SLICES-1:0] slice_old_fill;
  input logic walk_old_fill;
  input logic [NUM_SLICES-1:0] walk_wrsp_valid;
  input logic [RREC_W-1:0] walk_wrsp_rec;

  // Reset history
  // These flops start from known values because the first reset has not
  // been seen yet when the simulation begins.
  logic rst_q = 1'b1;
  logic rst_q2 = 1'b1;
  logic reset_seen_q = 1'b0;
  logic busy_q = 1'b0;

  // Lookup acceptance pipeline
  logic [NUM_PORTS-1:0] acc_d1_q;
  logic [NUM_PORTS-1:0] acc_d2_q;
  logic [NUM_PORTS*LK_ID_W-1:0] acc_id_d1_q;
  logic [NUM_PORTS*LK_ID_W-1:0] acc_id_d2_q;
  logic [NUM_PORTS*PN_W-1:0] acc_vpn_d1_q;
  logic [NUM_PORTS*PN_W-1:0] acc_vpn_d2_q;
  logic [NUM_PORTS*CTX_W-1:0] acc_ctx_d1_q;
  logic [NUM_PORTS*CTX_W-1:0] acc_ctx_d2_q;
  logic [NUM_PORTS*5-1:0] lk_out_q;

  // Outstanding miss requests per TLB
  logic [NUM_TLBS*MQ_DEPTH-1:0] mq_valid_q;
  logic [NUM_TLBS*MQ_DEPTH*PN_W-1:0] mq_vpn_q;
  logic [NUM_TLBS*MQ_DEPTH*CTX_W-1:0] mq_ctx_q;

  // Fills that came back older than the current epoch
  logic [NUM_TLBS*MQ_DEPTH-1:0] drop_valid_q;
  logic [NUM_TLBS*MQ_DEPTH*PN_W-1:0] drop_vpn_q;
  logic [NUM_TLBS*MQ_DEPTH*7-1:0] drop_age_q;

  // Shootdown state seen at the ports
  logic [NUM_CORES-1:0] inv_out_q;
  logic batch_active_q;
  logic [4:0] batch_len_q;
  logic [(1<<AXI_ID_W)-1:0] excl_id_q;

  logic [NUM_PORTS-1:0] lk_accept;
  logic [NUM_PORTS-1:0] port_hit;
  logic [NUM_PORTS-1:0] port_merge;
  logic [MAX_PORTS-1:0] port_hit_all;
  logic [NUM_TLBS-1:0] tlb_resend;
  logic old_fill_any;
  logic busy_now;
  logic [4:0] batch_len_now;
  logic [15:0] rsp_cause_seen;
  logic [3:0] rsp_status_seen;
  logic [3:0] rsp_size_seen;
  logic rsp_stage2_seen;
  logic rsp_table_seen;

  assign lk_accept = lk_req_valid & lk_req_ready;
  assign port_hit_all = MAX_PORTS'(port_hit);
  assign old_fill_any = (|l1_old_fill) | xbar_old_fill | (|slice_old_fill) | walk_old_fill;
  assign batch_len_now = sdn_bc_first ? 5'd1 : batch_len_q + 5'd1;

  function automatic int tlb_of_port(input int port);
    tlb_of_port = (port % 3 == 0) ? 2 * (port / 3) : 2 * (port / 3) + 1;
  endfunction

  // Classify every lookup two cycles after acceptance
  // The stage-2 root is left out of the context match because a host-mode
  // miss need not carry it.
  always_comb begin
    int   tlb;
    int   entry;
    logic missed;
    logic sent_now;
    port_hit   = '0;
    port_merge = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      tlb = tlb_of_port(p);
      missed = acc_d2_q[p] &&
          !(lk_rsp_valid[p] && lk_rsp_id[p*LK_ID_W+:LK_ID_W] == acc_id_d2_q[p*LK_ID_W+:LK_ID_W]);
      port_hit[p] = acc_d2_q[p] && !missed && lk_rsp_status[p*STATUS_W+:STATUS_W] == STATUS_OK;
      sent_now = l1_mreq_valid[tlb] && xbar_mreq_ready[tlb] &&
          l1_mreq[tlb*MREQ_W+MREQ_VPN_LSB+:PN_W] == acc_vpn_d2_q[p*PN_W+:PN_W];
      for (int m = 0; m < MQ_DEPTH; m++) begin
        entry = tlb * MQ_DEPTH + m;
        if (missed && !sent_now && mq_valid_q[entry] &&
            mq_vpn_q[entry*PN_W+:PN_W] == acc_vpn_d2_q[p*PN_W+:PN_W] &&
            mq_ctx_q[entry*CTX_W+:CTX_S2ROOT_LSB] == acc_ctx_d2_q[p*CTX_W+:CTX_S2ROOT_LSB]) begin
          port_merge[p] = 1'b1;
        end
      end
    end
  end

  // Spot a dropped fill asked for again
  always_comb begin
    tlb_resend = '0;
    for (int t = 0; t < NUM_TLBS; t++) begin
      for (int m = 0; m < MQ_DEPTH; m++) begin
        if (l1_mreq_valid[t] && xbar_mreq_ready[t] &&
            l1_mreq[t*MREQ_W+MREQ_MQID_LSB+:MQ_ID_W] == m[MQ_ID_W-1:0] &&
            drop_valid_q[t*MQ_DEPTH+m] &&
            l1_mreq[t*MREQ_W+MREQ_VPN_LSB+:PN_W] == drop_vpn_q[(t*MQ_DEPTH+m)*PN_W+:PN_W]) begin
          tlb_resend[t] = 1'b1;
        end
      end
    end
  end

  // Collect response kinds over all ports
  always_comb begin
    rsp_cause_seen = '0;
    rsp_status_seen = '0;
    rsp_size_seen = '0;
    rsp_stage2_seen = 1'b0;
    rsp_table_seen = 1'b0;
    busy_now = |inv_out_q;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (lk_out_q[p*5+:5] != 0) busy_now = 1'b1;
      if (lk_rsp_valid[p]) begin
        rsp_status_seen[lk_rsp_status[p*STATUS_W+:STATUS_W]] = 1'b1;
        if (lk_rsp_status[p*STATUS_W+:STATUS_W] == STATUS_OK) begin
          rsp_size_seen[lk_rsp_size[p*SIZE_W+:SIZE_W]] = 1'b1;
        end else begin
          rsp_cause_seen[lk_rsp_fault_cause[p*CAUSE_W+:CAUSE_W]] = 1'b1;
        end
        if (lk_rsp_status[p*STATUS_W+:STATUS_W] == STATUS_FAULT) begin
          rsp_stage2_seen = rsp_stage2_seen | (lk_rsp_fault_stage[p] == STAGE_2);
          rsp_table_seen  = rsp_table_seen | lk_rsp_fault_table[p];
        end
      end
    end
  end

  // Track lookups, misses and fills
  always @(posedge clk) begin
    if (!rst_n) begin
      acc_d1_q <= '0;
      acc_d2_q <= '0;
      lk_out_q <= '0;
      mq_valid_q <= '0;
      drop_valid_q <= '0;
    end else begin
      acc_d1_q <= lk_accept;
      acc_d2_q <= acc_d1_q;
      acc_id_d1_q <= lk_req_id;
      acc_id_d2_q <= acc_id_d1_q;
      acc_vpn_d2_q <= acc_vpn_d1_q;
      acc_ctx_d2_q <= acc_ctx_d1_q;
      for (int p = 0; p < NUM_PORTS; p++) begin
        acc_vpn_d1_q[p*PN_W+:PN_W]   <= lk_req_va[p*VA_W+PAGE_SHIFT+:PN_W];
        acc_ctx_d1_q[p*CTX_W+:CTX_W] <= csr_core_ctx[(p/3)*CTX_W+:CTX_W];
        if (lk_accept[p] && !lk_rsp_valid[p]) begin
          lk_out_q[p*5+:5] <= lk_out_q[p*5+:5] + 5'd1;
        end else if (!lk_accept[p] && lk_rsp_valid[p] && lk_out_q[p*5+:5] != 0) begin
          lk_out_q[p*5+:5] <= lk_out_q[p*5+:5] - 5'd1;
        end
      end
      for (int t = 0; t < NUM_TLBS; t++) begin
        for (int m = 0; m < MQ_DEPTH; m++) begin
          if (drop_valid_q[t*MQ_DEPTH+m]) begin
            drop_age_q[(t*MQ_DEPTH+m)*7+:7] <= drop_age_q[(t*MQ_DEPTH+m)*7+:7] + 7'd1;
            if (drop_age_q[(t*MQ_DEPTH+m)*7+:7] == RESEND_WINDOW - 1) begin
              drop_valid_q[t*MQ_DEPTH+m] <= 1'b0;
            end
          end
          if (xbar_fill_valid[t] && xbar_fill_mqid[t*MQ_ID_W+:MQ_ID_W] == m[MQ_ID_W-1:0]) begin
            mq_valid_q[t*MQ_DEPTH+m] <= 1'b0;
            drop_valid_q[t*MQ_DEPTH+m] <= mq_valid_q[t*MQ_DEPTH+m] &&
                xbar_fill_rec[t*RREC_W+RREC_STATUS_LSB+:STATUS_W] == STATUS_OK &&
                xbar_fill_rec[t*RREC_W+RREC_EPOCH_LSB+:EPOCH_W] != sdn_epoch;
            drop_vpn_q[(t*MQ_DEPTH+m)*PN_W+:PN_W] <= mq_vpn_q[(t*MQ_DEPTH+m)*PN_W+:PN_W];
            drop_age_q[(t*MQ_DEPTH+m)*7+:7] <= 7'd0;
          end
          if (l1_mreq_valid[t] && xbar_mreq_ready[t] &&
              l1_mreq[t*MREQ_W+MREQ_MQID_LSB+:MQ_ID_W] == m[MQ_ID_W-1:0]) begin
            mq_valid_q[t*MQ_DEPTH+m] <= 1'b1;
            mq_vpn_q[(t*MQ_DEPTH+m)*PN_W+:PN_W] <= l1_mreq[t*MREQ_W+MREQ_VPN_LSB+:PN_W];
            mq_ctx_q[(t*MQ_DEPTH+m)*CTX_W+:CTX_W] <= l1_mreq[t*MREQ_W+MREQ_CTX_LSB+:CTX_W];
            drop_valid_q[t*MQ_DEPTH+m] <= 1'b0;
          end
        end
      end
    end
  end

  // Track invalidations, batches and exclusive writes
  always @(posedge clk) begin
    if (!rst_n) begin
      inv_out_q <= '0;
      batch_active_q <= 1'b0;
      batch_len_q <= '0;
      excl_id_q <= '0;
    end else begin
      inv_out_q <= (inv_out_q | (inv_req_valid & inv_req_ready)) & ~inv_done;
      if (sdn_bc_valid && sdn_bc_first) batch_active_q <= 1'b1;
      else if (|inv_done) batch_active_q <= 1'b0;
      if (sdn_bc_valid) batch_len_q <= batch_len_now;
      if (m_axi_awvalid && m_axi_awready) excl_id_q[m_axi_awid] <= m_axi_awlock;
    end
  end

  // Follow reset edges
  always @(posedge clk) begin
    rst_q  <= rst_n;
    rst_q2 <= rst_q;
    busy_q <= rst_n && busy_now;
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // Lookup hits on every port of the full-size build
  c_l1_hit_port0 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[0]);
  c_l1_hit_port1 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[1]);
  c_l1_hit_port2 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[2]);
  c_l1_hit_port3 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[3]);
  c_l1_hit_port4 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[4]);
  c_l1_hit_port5 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[5]);
  c_l1_hit_port6 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[6]);
  c_l1_hit_port7 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[7]);
  c_l1_hit_port8 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[8]);
  c_l1_hit_port9 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[9]);
  c_l1_hit_port10 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[10]);
  c_l1_hit_port11 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[11]);
  c_l1_hit_port12 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[12]);
  c_l1_hit_port13 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[13]);
  c_l1_hit_port14 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[14]);
  c_l1_hit_port15 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[15]);
  c_l1_hit_port16 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[16]);
  c_l1_hit_port17 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[17]);
  c_l1_hit_port18 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[18]);
  c_l1_hit_port19 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[19]);
  c_l1_hit_port20 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[20]);
  c_l1_hit_port21 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[21]);
  c_l1_hit_port22 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[22]);
  c_l1_hit_port23 :
  cover property (@(posedge clk) disable iff (!rst_n) port_hit_all[23]);

  // Miss handling
  c_miss_merge :
  cover property (@(posedge clk) disable iff (!rst_n) |port_merge);
  c_fill_epoch_drop :
  cover property (@(posedge clk) disable iff (!rst_n) |tlb_resend);

  // Response status, size and fault record
  c_status_translation :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_status_seen[STATUS_OK]);
  c_status_fault :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_status_seen[STATUS_FAULT]);
  c_status_error :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_status_seen[STATUS_ERROR]);
  c_size_4k :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_size_seen[SIZE_4K]);
  c_size_2m :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_size_seen[SIZE_2M]);
  c_size_1g :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_size_seen[SIZE_1G]);
  c_fault_stage2 :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_stage2_seen);
  c_fault_table :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_table_seen);
  c_cause_not_present :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_cause_seen[CAUSE_NOT_PRESENT]);
  c_cause_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_cause_seen[CAUSE_RESERVED]);
  c_cause_perm_read :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_cause_seen[CAUSE_PERM_READ]);
  c_cause_perm_write :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_cause_seen[CAUSE_PERM_WRITE]);
  c_cause_perm_exec :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_cause_seen[CAUSE_PERM_EXEC]);
  c_cause_perm_user :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_cause_seen[CAUSE_PERM_USER]);
  c_cause_bus_error :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_cause_seen[CAUSE_BUS_ERROR]);
  c_cause_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_cause_seen[CAUSE_TIMEOUT]);
  c_cause_retry :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_cause_seen[CAUSE_RETRY]);
  c_cause_no_excl :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_cause_seen[CAUSE_NO_EXCL]);

  // Invalidation types on the broadcast
  c_inv_guest_va :
  cover property (@(posedge clk) disable iff (!rst_n)
      sdn_bc_valid && sdn_bc_desc[INVD_TYPE_LSB+:INV_TYPE_W] == INV_GUEST_VA);
  c_inv_guest_pcid :
  cover property (@(posedge clk) disable iff (!rst_n)
      sdn_bc_valid && sdn_bc_desc[INVD_TYPE_LSB+:INV_TYPE_W] == INV_GUEST_PCID);
  c_inv_guest_global :
  cover property (@(posedge clk) disable iff (!rst_n)
      sdn_bc_valid && sdn_bc_desc[INVD_TYPE_LSB+:INV_TYPE_W] == INV_GUEST_GLOBAL);
  c_inv_guest_all :
  cover property (@(posedge clk) disable iff (!rst_n)
      sdn_bc_valid && sdn_bc_desc[INVD_TYPE_LSB+:INV_TYPE_W] == INV_GUEST_ALL);
  c_inv_host_va :
  cover property (@(posedge clk) disable iff (!rst_n)
      sdn_bc_valid && sdn_bc_desc[INVD_TYPE_LSB+:INV_TYPE_W] == INV_HOST_VA);
  c_inv_host_asid :
  cover property (@(posedge clk) disable iff (!rst_n)
      sdn_bc_valid && sdn_bc_desc[INVD_TYPE_LSB+:INV_TYPE_W] == INV_HOST_ASID);
  c_inv_s2_ipa :
  cover property (@(posedge clk) disable iff (!rst_n)
      sdn_bc_valid && sdn_bc_desc[INVD_TYPE_LSB+:INV_TYPE_W] == INV_S2_IPA);
  c_inv_s2_vmid :
  cover property (@(posedge clk) disable iff (!rst_n)
      sdn_bc_valid && sdn_bc_desc[INVD_TYPE_LSB+:INV_TYPE_W] == INV_S2_VMID);

  // Batching and the old-fill gate
  c_batch_multi :
  cover property (@(posedge clk) disable iff (!rst_n) sdn_bc_valid && sdn_bc_first && !sdn_bc_last);
  c_batch_eight :
  cover property (@(posedge clk) disable iff (!rst_n)
      sdn_bc_valid && sdn_bc_last && batch_len_now == 5'd8);
  c_old_fill_gate :
  cover property (@(posedge clk) disable iff (!rst_n)
      (|inv_out_q) && !batch_active_q && !sdn_bc_valid && old_fill_any);

  // Memory port outcomes
  c_excl_exokay :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready && excl_id_q[m_axi_bid] && m_axi_bresp == AXI_EXOKAY);
  c_excl_okay :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready && excl_id_q[m_axi_bid] && m_axi_bresp == AXI_OKAY);
  c_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rresp == AXI_SLVERR);
  c_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rresp == AXI_DECERR);
  c_walk_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      (|walk_wrsp_valid) && walk_wrsp_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_ERROR &&
      walk_wrsp_rec[RREC_FCAUSE_LSB+:CAUSE_W] == CAUSE_TIMEOUT);

  // Registers and interrupt
  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pready && apb_pslverr);
  c_err_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(err_irq));

  // Reset under traffic and the first cycle after it
  // The first cycle after reset ends at the second rising edge with rst_n
  // high, because ready flops leave reset at the first one.
  c_reset_mid_traffic :
  cover property (@(posedge clk) rst_q && !rst_n && busy_q);
  c_lookup_after_reset :
  cover property (@(posedge clk) reset_seen_q && !rst_q2 && rst_q && rst_n && (|lk_accept));
  c_inv_after_reset :
  cover property (@(posedge clk) reset_seen_q && !rst_q2 && rst_q && rst_n && (|(inv_req_valid & inv_req_ready)));

endmodule

bind pst_top pst_cover_sva #(
    .NUM_CORES (NUM_CORES),
    .NUM_SLICES(NUM_SLICES)
) u_pst_cover_sva (.*);

// Flush cover points of an L1 TLB
module pst_cover_l1_sva #(
    parameter NUM_PORTS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] flush_kill,
    input logic [NUM_PORTS-1:0] s2_valid,
    input logic [NUM_PORTS-1:0] s2_replay,
    input logic [NUM_PORTS-1:0] rp_sel
);

  // Lookups and replays killed by a flush
  c_flush_kill_s2 :
  cover property (@(posedge clk) disable iff (!rst_n) |(flush_kill & s2_valid & ~s2_replay));
  c_flush_replay :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(flush_kill & (rp_sel | (s2_valid & s2_replay))));

endmodule

bind pst_l1tlb pst_cover_l1_sva #(
    .NUM_PORTS(NUM_PORTS)
) u_pst_cover_sva_l1 (
    .clk(clk),
    .rst_n(rst_n),
    .flush_kill(l1_flush_kill),
    .s2_valid(l1_valid_s2),
    .s2_replay(l1_replay_s2),
    .rp_sel(l1_rp_sel)
);

// Flush cover points of the L1 pending slots
module pst_cover_slots_sva #(
    parameter NUM_PORTS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] flush_kill,
    input logic [2:0] slot_state[0:NUM_PORTS*8-1]
);

  localparam SLOTS = 8;
  localparam [2:0] SLOT_WAIT = 3'd1;
  localparam [2:0] SLOT_ANSWER = 3'd2;
  localparam [2:0] SLOT_REPLAY = 3'd3;
  localparam [2:0] SLOT_FLY = 3'd4;
  localparam [2:0] SLOT_SENT = 3'd5;

  // Collect the states of the flushed slots
  logic [7:0] flushed_state;

  always_comb begin
    flushed_state = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (flush_kill[p]) flushed_state[slot_state[p*SLOTS+s]] = 1'b1;
      end
    end
  end

  c_flush_slot_wait :
  cover property (@(posedge clk) disable iff (!rst_n) flushed_state[SLOT_WAIT]);
  c_flush_slot_answer :
  cover property (@(posedge clk) disable iff (!rst_n) flushed_state[SLOT_ANSWER]);
  c_flush_slot_replay :
  cover property (@(posedge clk) disable iff (!rst_n) flushed_state[SLOT_REPLAY]);
  c_flush_slot_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) flushed_state[SLOT_FLY]);
  c_flush_slot_sent :
  cover property (@(posedge clk) disable iff (!rst_n) flushed_state[SLOT_SENT]);

endmodule

bind pst_l1_slots pst_cover_slots_sva #(
    .NUM_PORTS(NUM_PORTS)
) u_pst_cover_sva_slots (
    .clk(clk),
    .rst_n(rst_n),
    .flush_kill(flush_kill),
    .slot_state(l1_sl_state_q)
);

// Cancel cover points of the L2 MSHRs and park queue
module pst_cover_mshr_sva #(
    parameter NUM_MSHRS   = 8,
    parameter NUM_WAITERS = 16,
    parameter NUM_REPLAYS = 4,
    parameter NUM_CORES   = 8
) (
    clk,
    rst_n,
    orphan,
    wt_valid,
    wt_dead,
    wt_mshr,
    wt_dest,
    ms_valid,
    ms_cancel,
    ms_cancel_now,
    ms_has_any,
    ms_has_live,
    ms_vpn,
    ms_ctx,
    s3_take,
    s3_vpn,
    s3_ctx,
    rp_count,
    rp_req,
    rsp_take,
    rsp_mshr,
    withdraw
);

  `include "pst_defs.vh"

  localparam MS_W = $clog2(NUM_MSHRS);
  localparam WT_W = $clog2(NUM_WAITERS);
  localparam RP_CNT_W = $clog2(NUM_REPLAYS + 1);
  localparam ORPHAN_W = 2 * NUM_CORES * MQ_ENTRIES;

  input logic clk;
  input logic rst_n;
  input logic [ORPHAN_W-1:0] orphan;
  input logic [NUM_WAITERS-1:0] wt_valid;
  input logic [NUM_WAITERS-1:0] wt_dead;
  input logic [MS_W-1:0] wt_mshr[0:NUM_WAITERS-1];
  input logic [TLB_ID_W-1:0] wt_dest[0:NUM_WAITERS-1];
  input logic [NUM_MSHRS-1:0] ms_valid;
  input logic [NUM_MSHRS-1:0] ms_cancel;
  input logic [NUM_MSHRS-1:0] ms_cancel_now;
  input logic [NUM_MSHRS-1:0] ms_has_any;
  input logic [NUM_MSHRS-1:0] ms_has_live;
  input logic [PN_W-1:0] ms_vpn[0:NUM_MSHRS-1];
  input logic [CTX_W-1:0] ms_ctx[0:NUM_MSHRS-1];
  input logic s3_take;
  input logic [PN_W-1:0] s3_vpn;
  input logic [CTX_W-1:0] s3_ctx;
  input logic [RP_CNT_W-1:0] rp_count;
  input logic [SREQ_W-1:0] rp_req[0:NUM_REPLAYS-1];
  input logic rsp_take;
  input logic [MSHR_ID_W-1:0] rsp_mshr;
  input logic withdraw;

  // Cores with dead and with live waiters on each MSHR
  logic [NUM_CORES-1:0] dead_cores[NUM_MSHRS];
  logic [NUM_CORES-1:0] live_cores[NUM_MSHRS];
  logic merged_mixed;

  always_comb begin
    logic one_core;
    merged_mixed = 1'b0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      dead_cores[m] = '0;
      live_cores[m] = '0;
    end
    for (int w = 0; w < NUM_WAITERS; w++) begin
      if (wt_valid[w] && wt_dead[w]) dead_cores[wt_mshr[w]][wt_dest[w]>>1] = 1'b1;
      if (wt_valid[w] && !wt_dead[w]) live_cores[wt_mshr[w]][wt_dest[w]>>1] = 1'b1;
    end
    for (int m = 0; m < NUM_MSHRS; m++) begin
      one_core = (dead_cores[m] == live_cores[m]) && $onehot(dead_cores[m]);
      if (dead_cores[m] != 0 && live_cores[m] != 0 && !one_core) merged_mixed = 1'b1;
    end
  end

  // A live S3 miss of the key of a cancelled or cancelling MSHR
  logic live_miss_cancelled_key;

  always_comb begin
    live_miss_cancelled_key = 1'b0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (s3_take && ms_valid[m] && ms_vpn[m] == s3_vpn && ms_ctx[m] == s3_ctx &&
          (ms_cancel[m] || (ms_has_any[m] && !ms_has_live[m])))
        live_miss_cancelled_key = 1'b1;
    end
  end

  // A dead request in a full park queue
  logic park_full_dead;

  always_comb begin
    int id;
    park_full_dead = 1'b0;
    if (rp_count == NUM_REPLAYS[RP_CNT_W-1:0]) begin
      for (int r = 0; r < NUM_REPLAYS; r++) begin
        id = int'(rp_req[r][SREQ_SRC_LSB+:TLB_ID_W]) * MQ_ENTRIES +
            int'(rp_req[r][SREQ_MREQ_LSB+MREQ_MQID_LSB+:MQ_ID_W]);
        if (id < ORPHAN_W && orphan[id]) park_full_dead = 1'b1;
      end
    end
  end

  c_cancel_merge_cores :
  cover property (@(posedge clk) disable iff (!rst_n) merged_mixed);
  c_cancel_park_full :
  cover property (@(posedge clk) disable iff (!rst_n) park_full_dead);
  c_cancel_orphan_at_result :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_take && ms_cancel_now[rsp_mshr[MS_W-1:0]]);
  c_cancel_live_miss_s3 :
  cover property (@(posedge clk) disable iff (!rst_n) live_miss_cancelled_key);
  c_cancel_withdraw :
  cover property (@(posedge clk) disable iff (!rst_n) withdraw);

endmodule

bind pst_l2_mshr pst_cover_mshr_sva #(
    .NUM_MSHRS  (NUM_MSHRS),
    .NUM_WAITERS(NUM_WAITERS),
    .NUM_REPLAYS(NUM_REPLAYS),
    .NUM_CORES  (NUM_CORES)
) u_pst_cover_sva_mshr (
    .clk(clk),
    .rst_n(rst_n),
    .orphan(orphan),
    .wt_valid(wt_valid_q),
    .wt_dead(wt_dead),
    .wt_mshr(wt_mshr_q),
    .wt_dest(wt_dest_q),
    .ms_valid(ms_valid_q),
    .ms_cancel(ms_cancel_q),
    .ms_cancel_now(ms_cancel_now),
    .ms_has_any(ms_has_any),
    .ms_has_live(ms_has_live),
    .ms_vpn(ms_vpn_q),
    .ms_ctx(ms_ctx_q),
    .s3_take(s3_take),
    .s3_vpn(s3_vpn),
    .s3_ctx(s3_ctx),
    .rp_count(rp_count_q),
    .rp_req(rp_req_q),
    .rsp_take(rsp_take),
    .rsp_mshr(wrsp_mshr),
    .withdraw(wq_withdraw)
);

// Cancel cover points of the walk contexts
module pst_cover_walk_sva #(
    parameter NUM_WALKERS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_WALKERS-1:0] cancel_match,
    input logic [NUM_WALKERS-1:0] cancelled,
    input logic [NUM_WALKERS-1:0] idle,
    input logic [NUM_WALKERS-1:0] update_wait,
    input logic [NUM_WALKERS-1:0] fill,
    input logic [NUM_WALKERS-1:0] expired,
    input logic [NUM_WALKERS-1:0] done_take
);

  // A cancel that reaches a busy context for the first time
  logic [NUM_WALKERS-1:0] cancel_new;
  assign cancel_new = cancel_match & ~cancelled & ~idle;

  c_cancel_walk_update_wait :
  cover property (@(posedge clk) disable iff (!rst_n) |(cancel_new & update_wait));
  c_cancel_walk_expired :
  cover property (@(posedge clk) disable iff (!rst_n) |(cancel_new & expired));
  c_cancel_walk_result :
  cover property (@(posedge clk) disable iff (!rst_n) |(cancel_new & (done_take | fill)));

endmodule

bind pst_walk_ctl pst_cover_walk_sva #(
    .NUM_WALKERS(NUM_WALKERS)
) u_pst_cover_sva_walk (
    .clk(clk),
    .rst_n(rst_n),
    .cancel_match(cancel_match),
    .cancelled(w_cancel),
    .idle(ph_idle),
    .update_wait(ph_adwait),
    .fill(ph_fill),
    .expired(w_expired),
    .done_take(done_take)
);
