// Stale-fill checker for fill receivers

module pst_nostale_sva #(
    parameter SAME_CYCLE = 1
) (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready,
    input logic [147:0] req,
    input logic fill_valid,
    input logic [2:0] fill_id,
    input logic [110:0] fill_rec,
    input logic fill_kill,
    input logic sdn_bc_valid,
    input logic [67:0] sdn_bc_desc,
    input logic [2:0] sdn_bc_epoch,
    input logic sdn_bc_first
);

  `include "pst_defs.vh"
  `include "pst_inv_match.vh"

  localparam NUM_IDS = 8;
  localparam BATCH_MAX = 8;

  // Stop on port widths that no longer match the records
  initial begin
    if ($bits(req) != WREQ_W || $bits(fill_rec) != RREC_W)
      $fatal(1, "pst_nostale_sva: record widths %0d and %0d, expected %0d and %0d", $bits(req),
             $bits(fill_rec), WREQ_W, RREC_W);
  end

  // Receiver epoch, taken at the first descriptor of a batch
  logic [EPOCH_W-1:0] stale_epoch_q;
  wire [EPOCH_W-1:0] stale_epoch = sdn_bc_first ? sdn_bc_epoch : stale_epoch_q;

  // Descriptors of the current batch, in arrival order
  logic [INVD_W-1:0] stale_desc_q[BATCH_MAX];
  logic [BATCH_MAX-1:0] stale_desc_v_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_epoch_q  <= '0;
      stale_desc_v_q <= '0;
      for (int i = 0; i < BATCH_MAX; i++) stale_desc_q[i] <= '0;
    end else if (sdn_bc_valid) begin
      stale_epoch_q <= stale_epoch;
      if (sdn_bc_first) begin
        stale_desc_v_q  <= BATCH_MAX'(1);
        stale_desc_q[0] <= sdn_bc_desc;
      end else begin
        for (int i = 1; i < BATCH_MAX; i++) begin
          if (stale_desc_v_q[i-1] && !stale_desc_v_q[i]) begin
            stale_desc_v_q[i] <= 1'b1;
            stale_desc_q[i]   <= sdn_bc_desc;
          end
        end
      end
    end
  end

  // Requests by ID, for the tags of the entry a fill would make
  logic [WREQ_W-1:0] stale_req_q[NUM_IDS];
  logic [NUM_IDS-1:0] stale_resend_q;
  logic [WREQ_W-1:0] fill_req;
  assign fill_req = stale_req_q[fill_id];

  wire [MODE_W-1:0] fill_mode = fill_req[MREQ_CTX_LSB+CTX_MODE_LSB+:MODE_W];
  wire [VMID_W-1:0] fill_vmid = fill_req[MREQ_CTX_LSB+CTX_VMID_LSB+:VMID_W];
  wire [TAGID_W-1:0] fill_tagid = fill_req[MREQ_CTX_LSB+CTX_TAGID_LSB+:TAGID_W];
  wire [PN_W-1:0] fill_vpn = fill_req[MREQ_VPN_LSB+:PN_W];
  wire fill_global = fill_rec[RREC_GLOBAL_LSB];
  wire [SIZE_W-1:0] fill_gsize = fill_rec[RREC_GSIZE_LSB+:SIZE_W];
  wire [EPOCH_W-1:0] fill_epoch = fill_rec[RREC_EPOCH_LSB+:EPOCH_W];
  wire fill_ok = fill_valid && (fill_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_OK);

  // Find a descriptor of the current batch that covers the fill
  logic fill_covered;
  always_comb begin
    fill_covered = (SAME_CYCLE != 0) && sdn_bc_valid && pst_inv_covers_tlb(
        sdn_bc_desc, fill_mode, fill_vmid, fill_tagid, fill_global, fill_vpn, fill_gsize);
    for (int i = 0; i < BATCH_MAX; i++) begin
      if (stale_desc_v_q[i] && !sdn_bc_first && pst_inv_covers_tlb(
              stale_desc_q[i], fill_mode, fill_vmid, fill_tagid, fill_global, fill_vpn, fill_gsize
          ))
        fill_covered = 1'b1;
    end
  end

  // A fill older than the batch of a covering descriptor is stale
  wire fill_older = (fill_epoch + 1'b1 == stale_epoch);
  wire fill_stale = fill_ok && fill_older && fill_covered;
  wire req_take = req_valid && req_ready;
  wire [2:0] req_id = req[MREQ_MQID_LSB+:3];

  // Remember the ID of the last fill, whose late kill comes one cycle later
  logic [2:0] stale_last_id_q;

  // A fill that the L1 wrote and removes again in the next cycle, because a
  // descriptor of its own cycle covers it, is asked again by its waiters
  // through new misses, so its entry owes no resend.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_resend_q <= '0;
      stale_last_id_q <= '0;
      for (int i = 0; i < NUM_IDS; i++) stale_req_q[i] <= '0;
    end else begin
      stale_last_id_q <= fill_id;
      if (fill_kill) stale_resend_q[stale_last_id_q] <= 1'b0;
      if (fill_stale) stale_resend_q[fill_id] <= 1'b1;
      if (req_take) begin
        stale_req_q[req_id] <= req;
        stale_resend_q[req_id] <= 1'b0;
      end
    end
  end

  // Keep every fill within one epoch of its receiver
  a_nostale_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fill_ok || (fill_epoch == stale_epoch) || fill_older);

  // Drop a stale fill, so its request goes out again unchanged
  a_nostale_resend :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(req_take && stale_resend_q[req_id]) ||
      (req[MREQ_VPN_LSB+:PN_W] == stale_req_q[req_id][MREQ_VPN_LSB+:PN_W] &&
       req[MREQ_CTX_LSB+:CTX_W] == stale_req_q[req_id][MREQ_CTX_LSB+:CTX_W]));
  a_nostale_no_refill :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_valid && stale_resend_q[fill_id]));

endmodule

bind pst_l1tlb pst_nostale_sva #(
    .SAME_CYCLE(1)
) u_pst_nostale_l1_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(mreq_valid),
    .req_ready(mreq_ready),
    .req(mreq),
    .fill_valid(fill_valid),
    .fill_id(fill_mqid),
    .fill_rec(fill_rec),
    .fill_kill(l1_fill_kill_q),
    .sdn_bc_valid(sdn_bc_valid),
    .sdn_bc_desc(sdn_bc_desc),
    .sdn_bc_epoch(sdn_bc_epoch),
    .sdn_bc_first(sdn_bc_first)
);

bind pst_l2slice pst_nostale_sva #(
    .SAME_CYCLE(0)
) u_pst_nostale_slice_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(wreq_valid),
    .req_ready(wreq_ready),
    .req(wreq),
    .fill_valid(wrsp_valid),
    .fill_id(wrsp_mshr),
    .fill_rec(wrsp_rec),
    .fill_kill(1'b0),
    .sdn_bc_valid(sdn_bc_valid),
    .sdn_bc_desc(sdn_bc_desc),
    .sdn_bc_epoch(sdn_bc_epoch),
    .sdn_bc_first(sdn_bc_first)
);
