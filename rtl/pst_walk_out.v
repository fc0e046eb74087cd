// Walk results and fills

module pst_walk_out (
    clk,
    rst_n,
    done_valid,
    done_slice,
    done_mshr,
    done_rec,
    done_mark,
    done_cancel,
    done_ras_valid,
    done_ras_class,
    done_core,
    done_ras_addr,
    s1f_valid,
    s1f_mode,
    s1f_vmid,
    s1f_tagid,
    s1f_root,
    s1f_vpn,
    s1f_data,
    s2wcf_valid,
    s2wcf_vmid,
    s2wcf_ipa,
    s2wcf_level,
    s2wcf_pa,
    ntf_valid,
    ntf_vmid,
    ntf_ipa,
    ntf_ppn,
    ntf_size,
    ntf_perm,
    ntf_mt,
    sdn_bc_valid,
    sdn_bc_epoch,
    sdn_bc_last,
    wrsp_valid,
    wrsp_mshr,
    wrsp_rec,
    cancel_count,
    ras_valid,
    ras_event,
    s1_fill_valid,
    s1_fill,
    s1_fill_epoch,
    s2wc_fill_valid,
    s2wc_fill,
    s2wc_fill_epoch,
    ntlb_fill_valid,
    ntlb_fill,
    ntlb_fill_epoch,
    inv_ack,
    old_fill
);

  parameter NUM_SLICES = 4;

  `include "pst_defs.vh"

  input clk;
  input rst_n;
  input done_valid;
  input [SLICE_ID_W-1:0] done_slice;
  input [MSHR_ID_W-1:0] done_mshr;
  input [RREC_W-1:0] done_rec;
  input done_mark;
  input done_cancel;
  input done_ras_valid;
  input [RAS_CLASS_W-1:0] done_ras_class;
  input [CORE_W-1:0] done_core;
  input [PA_W-1:0] done_ras_addr;
  input s1f_valid;
  input [MODE_W-1:0] s1f_mode;
  input [VMID_W-1:0] s1f_vmid;
  input [TAGID_W-1:0] s1f_tagid;
  input [PN_W-1:0] s1f_root;
  input [PN_W-1:0] s1f_vpn;
  input [S1R_W_TOTAL-1:0] s1f_data;
  input s2wcf_valid;
  input [VMID_W-1:0] s2wcf_vmid;
  input [PN_W-1:0] s2wcf_ipa;
  input [1:0] s2wcf_level;
  input [PN_W-1:0] s2wcf_pa;
  input ntf_valid;
  input [VMID_W-1:0] ntf_vmid;
  input [PN_W-1:0] ntf_ipa;
  input [PN_W-1:0] ntf_ppn;
  input [SIZE_W-1:0] ntf_size;
  input [2:0] ntf_perm;
  input [MT_W-1:0] ntf_mt;
  input sdn_bc_valid;
  input [EPOCH_W-1:0] sdn_bc_epoch;
  input sdn_bc_last;
  output [NUM_SLICES-1:0] wrsp_valid;
  output [MSHR_ID_W-1:0] wrsp_mshr;
  output [RREC_W-1:0] wrsp_rec;
  output cancel_count;
  output ras_valid;
  output [RASE_W-1:0] ras_event;
  output s1_fill_valid;
  output [S1F_W-1:0] s1_fill;
  output [EPOCH_W-1:0] s1_fill_epoch;
  output s2wc_fill_valid;
  output [S2F_W-1:0] s2wc_fill;
  output [EPOCH_W-1:0] s2wc_fill_epoch;
  output ntlb_fill_valid;
  output [NTF_W-1:0] ntlb_fill;
  output [EPOCH_W-1:0] ntlb_fill_epoch;
  output inv_ack;
  output old_fill;

  reg [EPOCH_W-1:0] walk_epoch;
  reg walk_inv_ack;
  integer slice_rsp;

  // Epoch and acknowledgment
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_epoch   <= {EPOCH_W{1'b0}};
      walk_inv_ack <= 1'b0;
    end else begin
      walk_inv_ack <= sdn_bc_valid && sdn_bc_last;
      if (sdn_bc_valid && sdn_bc_last) walk_epoch <= sdn_bc_epoch;
    end
  end

  assign inv_ack = walk_inv_ack;

  // Result, fill and error-event registers
  reg wrsp_v_q;
  reg [SLICE_ID_W-1:0] wrsp_slice_q;
  reg [MSHR_ID_W-1:0] wrsp_mshr_q;
  reg [RREC_W-1:0] wrsp_rec_q;
  reg ras_v_q;
  reg cancel_count_q;
  reg [RASE_W-1:0] ras_event_q;
  reg s1f_v_q;
  reg [S1F_W-1:0] s1f_q;
  reg [EPOCH_W-1:0] s1f_epoch_q;
  reg s2wcf_v_q;
  reg [S2F_W-1:0] s2wcf_q;
  reg [EPOCH_W-1:0] s2wcf_epoch_q;
  reg ntf_v_q;
  reg [NTF_W-1:0] ntf_q;
  reg [EPOCH_W-1:0] ntf_epoch_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrsp_v_q <= 1'b0;
      ras_v_q <= 1'b0;
      cancel_count_q <= 1'b0;
      s1f_v_q <= 1'b0;
      s2wcf_v_q <= 1'b0;
      ntf_v_q <= 1'b0;
    end else begin
      wrsp_v_q <= done_valid;
      ras_v_q <= done_valid && done_ras_valid && !done_cancel;
      cancel_count_q <= done_valid && done_cancel;
      s1f_v_q <= s1f_valid;
      s2wcf_v_q <= s2wcf_valid;
      ntf_v_q <= ntf_valid;
    end
  end

  always @(posedge clk) begin
    // Send a result with the current epoch and the context mark
    // A cancelled walk sends only its status and the epoch.
    wrsp_slice_q <= done_slice;
    wrsp_mshr_q <= done_mshr;
    wrsp_rec_q <= done_cancel ? {{(RREC_W - STATUS_W) {1'b0}}, STATUS_CANCELLED} : done_rec;
    wrsp_rec_q[RREC_EPOCH_LSB+:EPOCH_W] <= walk_epoch;
    wrsp_rec_q[RREC_AO_LSB] <= done_mark && !done_cancel;
    ras_event_q[RASE_CLASS_LSB+:RAS_CLASS_W] <= done_ras_class;
    ras_event_q[RASE_CORE_LSB+:CORE_W] <= done_core;
    ras_event_q[RASE_ADDR_LSB+:PA_W] <= done_ras_addr;

    // Fill the S1WC
    s1f_q[S1F_MODE_LSB+:MODE_W] <= s1f_mode;
    s1f_q[S1F_VMID_LSB+:VMID_W] <= s1f_vmid;
    s1f_q[S1F_TAGID_LSB+:TAGID_W] <= s1f_tagid;
    s1f_q[S1F_ROOT_LSB+:PN_W] <= s1f_root;
    s1f_q[S1F_VPN_LSB+:PN_W] <= s1f_vpn;
    s1f_q[S1F_DATA_LSB+:S1R_W_TOTAL] <= s1f_data;
    s1f_epoch_q <= walk_epoch;

    // Fill the S2WC
    s2wcf_q[S2F_VMID_LSB+:VMID_W] <= s2wcf_vmid;
    s2wcf_q[S2F_IPA_LSB+:PN_W] <= s2wcf_ipa;
    s2wcf_q[S2F_LEVEL_LSB+:2] <= s2wcf_level;
    s2wcf_q[S2F_PA_LSB+:PN_W] <= s2wcf_pa;
    s2wcf_epoch_q <= walk_epoch;

    // Fill the NTLB
    ntf_q[NTF_VMID_LSB+:VMID_W] <= ntf_vmid;
    ntf_q[NTF_IPA_LSB+:PN_W] <= ntf_ipa;
    ntf_q[NTF_PPN_LSB+:PN_W] <= ntf_ppn;
    ntf_q[NTF_SIZE_LSB+:SIZE_W] <= ntf_size;
    ntf_q[NTF_PERM_LSB+:3] <= ntf_perm;
    ntf_q[NTF_MT_LSB+:MT_W] <= ntf_mt;
    ntf_epoch_q <= walk_epoch;
  end

  // Slice select of the result
  reg [NUM_SLICES-1:0] wrsp_onehot;

  always @* begin
    wrsp_onehot = {NUM_SLICES{1'b0}};
    for (slice_rsp = 0; slice_rsp < NUM_SLICES; slice_rsp = slice_rsp + 1) begin
      wrsp_onehot[slice_rsp] = wrsp_v_q && (wrsp_slice_q == slice_rsp[SLICE_ID_W-1:0]);
    end
  end

  assign wrsp_valid = wrsp_onehot;
  assign wrsp_mshr = wrsp_mshr_q;
  assign wrsp_rec = wrsp_rec_q;
  assign cancel_count = cancel_count_q;
  assign ras_valid = ras_v_q;
  assign ras_event = ras_event_q;
  assign s1_fill_valid = s1f_v_q;
  assign s1_fill = s1f_q;
  assign s1_fill_epoch = s1f_epoch_q;
  assign s2wc_fill_valid = s2wcf_v_q;
  assign s2wc_fill = s2wcf_q;
  assign s2wc_fill_epoch = s2wcf_epoch_q;
  assign ntlb_fill_valid = ntf_v_q;
  assign ntlb_fill = ntf_q;
  assign ntlb_fill_epoch = ntf_epoch_q;

  // Translations and fills held with an older epoch
  assign old_fill = (wrsp_v_q && (wrsp_rec_q[RREC_STATUS_LSB+:STATUS_W] == STATUS_OK) &&
                     (wrsp_rec_q[RREC_EPOCH_LSB+:EPOCH_W] != walk_epoch)) ||
      (s1f_v_q && (s1f_epoch_q != walk_epoch)) || (s2wcf_v_q && (s2wcf_epoch_q != walk_epoch)) ||
      (ntf_v_q && (ntf_epoch_q != walk_epoch));

endmodule
