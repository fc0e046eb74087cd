// Walker checker

module pst_walk_sva #(
    parameter NUM_SLICES  = 4,
    parameter NUM_WALKERS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_SLICES-1:0] wreq_valid,
    input logic [NUM_SLICES-1:0] wreq_ready,
    input logic [NUM_SLICES*148-1:0] wreq,
    input logic [NUM_SLICES-1:0] wrsp_valid,
    input logic [2:0] wrsp_mshr,
    input logic [110:0] wrsp_rec,
    input logic [NUM_SLICES*8-1:0] wcancel,
    input logic cancel_count,
    input logic rd_valid,
    input logic rd_ready,
    input logic [2:0] rd_ctx,
    input logic [47:0] rd_addr,
    input logic rd_rsp_valid,
    input logic [2:0] rd_rsp_ctx,
    input logic cancel_valid,
    input logic [2:0] cancel_ctx,
    input logic ad_valid,
    input logic ad_ready,
    input logic [2:0] ad_ctx,
    input logic [47:0] ad_addr,
    input logic [63:0] ad_expect,
    input logic [63:0] ad_set,
    input logic ad_host,
    input logic ad_rsp_valid,
    input logic [2:0] ad_rsp_ctx,
    input logic s1_lk_valid,
    input logic s2_lk_valid,
    input logic s1_fill_valid,
    input logic s2wc_fill_valid,
    input logic ntlb_fill_valid,
    input logic sdn_bc_valid,
    input logic [67:0] sdn_bc_desc,
    input logic sdn_bc_last,
    input logic inv_ack,
    input logic ras_valid,
    input logic [NUM_WALKERS-1:0] stale,
    input logic [NUM_WALKERS-1:0] fill_phase,
    input logic [NUM_WALKERS-1:0] s1_fill_req,
    input logic [NUM_WALKERS-1:0] alloc_take,
    input logic [NUM_WALKERS-1:0] idle_phase,
    input logic [NUM_WALKERS-1:0] busy_stale,
    input logic done_valid,
    input logic [2:0] done_sel,
    input logic s1_fill_pick,
    input logic [2:0] s1_fill_sel,
    input logic s2wc_fill_pick,
    input logic [2:0] s2wc_fill_sel,
    input logic ntlb_fill_pick,
    input logic [2:0] ntlb_fill_sel,
    input logic [NUM_WALKERS-1:0] s1_take,
    input logic [NUM_WALKERS-1:0] s2_take,
    input logic [NUM_WALKERS-1:0] step_take,
    input logic [2:0] eng_ctx,
    input logic [1:0] eng_ev,
    input logic eng_s1wc_use,
    input logic eng_ntlb_hit,
    input logic eng_s2wc_hit
);

  `include "pst_defs.vh"
  `include "pst_inv_match.vh"

  // Stop on a record width that the port list no longer matches
  initial begin
    if (WREQ_W != 148 || RREC_W != 111 || INVD_W != 68)
      $fatal(1, "pst_walk_sva: port widths out of date");
  end

  // Requests waiting for their result, by slice and MSHR ID
  logic [NUM_SLICES*8-1:0] sva_pend;
  logic [ NUM_WALKERS-1:0] sva_rd_out;
  logic [ NUM_WALKERS-1:0] sva_ad_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_pend   <= '0;
      sva_rd_out <= '0;
      sva_ad_out <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (wreq_valid[s] && wreq_ready[s]) sva_pend[s*8+wreq[s*WREQ_W+:3]] <= 1'b1;
        if (wrsp_valid[s]) sva_pend[s*8+wrsp_mshr] <= 1'b0;
      end
      if (rd_valid && rd_ready) sva_rd_out[rd_ctx] <= 1'b1;
      if (rd_rsp_valid) sva_rd_out[rd_rsp_ctx] <= 1'b0;
      if (ad_valid && ad_ready) sva_ad_out[ad_ctx] <= 1'b1;
      if (ad_rsp_valid) sva_ad_out[ad_rsp_ctx] <= 1'b0;
      if (cancel_valid) begin
        sva_rd_out[cancel_ctx] <= 1'b0;
        sva_ad_out[cancel_ctx] <= 1'b0;
      end
    end
  end

  // Exactly one result per accepted request
  wire [2:0] sva_rsp_slice_hits = 3'($countones(wrsp_valid));
  logic sva_rsp_pending;
  logic sva_req_fresh;

  always_comb begin
    sva_rsp_pending = 1'b1;
    sva_req_fresh   = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (wrsp_valid[s] && !sva_pend[s*8+wrsp_mshr]) sva_rsp_pending = 1'b0;
      if (wreq_valid[s] && wreq_ready[s] && sva_pend[s*8+wreq[s*WREQ_W+:3]]) sva_req_fresh = 1'b0;
    end
  end

  a_rsp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) sva_rsp_slice_hits <= 3'd1);
  a_rsp_once :
  assert property (@(posedge clk) disable iff (!rst_n) sva_rsp_pending);
  a_req_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) sva_req_fresh);

  // One read and one update outstanding per context
  a_rd_one :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_valid && rd_ready) |-> !sva_rd_out[rd_ctx]);
  a_rd_rsp_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> sva_rd_out[rd_rsp_ctx]);
  a_ad_one :
  assert property (@(posedge clk) disable iff (!rst_n) (ad_valid && ad_ready) |-> !sva_ad_out[ad_ctx]);
  a_ad_rsp_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ad_rsp_valid |-> sva_ad_out[ad_rsp_ctx]);
  a_cancel_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_valid |-> (sva_rd_out[cancel_ctx] || sva_ad_out[cancel_ctx] ||
                        (rd_valid && rd_ctx == cancel_ctx) || (ad_valid && ad_ctx == cancel_ctx)));

  // Cancellation
  // The checker follows the request of every context from the ports and
  // cancels the context when its cancel bit is high before its result is
  // taken into the result register.
  logic [NUM_WALKERS-1:0] sva_live;
  logic [NUM_WALKERS-1:0] sva_cancel;
  logic [NUM_WALKERS-1:0] sva_cancel_bit;
  logic [4:0] sva_id[NUM_WALKERS];
  logic [4:0] sva_take_id;
  logic sva_done_cancel;
  logic sva_s1f_cancel;
  logic sva_s2wcf_cancel;
  logic sva_ntf_cancel;
  wire sva_rsp_cancelled = (wrsp_valid != '0) &&
      (wrsp_rec[RREC_STATUS_LSB+:STATUS_W] == STATUS_CANCELLED);

  // Find the cancel bit of each context
  always_comb begin
    sva_take_id = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (wreq_valid[s] && wreq_ready[s]) sva_take_id = 5'(s * 8) + 5'(wreq[s*WREQ_W+:3]);
    end
    for (int c = 0; c < NUM_WALKERS; c++) sva_cancel_bit[c] = wcancel[sva_id[c]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_live <= '0;
      sva_cancel <= '0;
      sva_done_cancel <= 1'b0;
      sva_s1f_cancel <= 1'b0;
      sva_s2wcf_cancel <= 1'b0;
      sva_ntf_cancel <= 1'b0;
      for (int c = 0; c < NUM_WALKERS; c++) sva_id[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_WALKERS; c++) begin
        if (alloc_take[c]) begin
          sva_live[c] <= 1'b1;
          sva_cancel[c] <= 1'b0;
          sva_id[c] <= sva_take_id;
        end else if (done_valid && done_sel == c) begin
          sva_live[c] <= 1'b0;
        end else if (sva_live[c] && sva_cancel_bit[c]) begin
          sva_cancel[c] <= 1'b1;
        end
      end
      sva_done_cancel  <= done_valid && sva_cancel[done_sel];
      sva_s1f_cancel   <= s1_fill_pick && sva_cancel[s1_fill_sel];
      sva_s2wcf_cancel <= s2wc_fill_pick && sva_cancel[s2wc_fill_sel];
      sva_ntf_cancel   <= ntlb_fill_pick && sva_cancel[ntlb_fill_sel];
    end
  end

  // Handshake payloads hold until taken or withdrawn by a cancel
  // A context that sees its cancel bit withdraws a held read or update
  // without cancel_valid, because neither port has seen it. The checker
  // sees that cancel in its own registered flag in the next cycle.
  wire sva_rd_withdraw = cancel_valid && rd_valid && (rd_ctx == cancel_ctx);
  wire sva_ad_withdraw = cancel_valid && ad_valid && (ad_ctx == cancel_ctx);

  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_valid && !rd_ready && !sva_rd_withdraw) |=> ((rd_valid && $stable(
      rd_ctx
  ) && $stable(
      rd_addr
  )) || sva_cancel[$past(
      rd_ctx
  )]));
  a_ad_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (ad_valid && !ad_ready && !sva_ad_withdraw) |=>
      ((ad_valid && $stable(
      ad_ctx
  ) && $stable(
      ad_addr
  ) && $stable(
      ad_expect
  ) && $stable(
      ad_set
  ) && $stable(
      ad_host
  )) || sva_cancel[$past(
      ad_ctx
  )]));

  a_rd_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sva_rd_withdraw && !rd_ready) |=> !rd_valid);
  a_ad_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sva_ad_withdraw && !ad_ready) |=> !ad_valid);

  // Acknowledge a batch once, the cycle after its last descriptor
  a_ack :
  assert property (@(posedge clk) disable iff (!rst_n) inv_ack == $past(
      sdn_bc_valid && sdn_bc_last
  ));

  // Fill phase
  // pst_walk_ctl picks the S1WC fill without an arbiter and leaves the stale
  // flag out of the fill phase, so it relies on the two rules below. Two
  // requesters would merge their context numbers in s1f_sel.

  // Allow one S1WC fill requester
  a_s1_fill_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(s1_fill_req));

  // Keep stale contexts out of the fill phase
  a_fill_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_phase & stale) == '0);

  // Answer-only marks
  // The checker keeps its own mark of every context from the requests and
  // descriptors at the ports, so a context that loses its mark is caught too.
  logic [NUM_WALKERS-1:0] sva_mark;
  logic [NUM_WALKERS-1:0] sva_mark_now;
  logic [NUM_WALKERS-1:0] sva_mark_covered;
  logic [CTX_W-1:0] sva_ctx[NUM_WALKERS];
  logic [WREQ_W-1:0] sva_take_req;
  logic sva_take_mark;
  logic sva_s1f_marked;
  logic sva_s2wcf_marked;
  logic sva_ntf_marked;
  logic sva_done_marked;

  // Find the request taken in this cycle and the marks of this cycle
  always_comb begin
    sva_take_req = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (wreq_valid[s] && wreq_ready[s]) sva_take_req = wreq[s*WREQ_W+:WREQ_W];
    end
    sva_take_mark = sva_take_req[MREQ_MARK_LSB] || (sdn_bc_valid && pst_inv_marks(
      sdn_bc_desc,
      sva_take_req[MREQ_CTX_LSB+CTX_MODE_LSB+:MODE_W],
      sva_take_req[MREQ_CTX_LSB+CTX_VMID_LSB+:VMID_W],
      sva_take_req[MREQ_CTX_LSB+CTX_TAGID_LSB+:TAGID_W]
    ));
    for (int c = 0; c < NUM_WALKERS; c++) begin
      sva_mark_now[c] = sdn_bc_valid && pst_inv_marks(
        sdn_bc_desc,
        sva_ctx[c][CTX_MODE_LSB+:MODE_W],
        sva_ctx[c][CTX_VMID_LSB+:VMID_W],
        sva_ctx[c][CTX_TAGID_LSB+:TAGID_W]
      );
      sva_mark_covered[c] = !sva_mark_now[c] || idle_phase[c] || busy_stale[c];
    end
  end

  // Track the mark of every context from its request to its next one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_mark <= '0;
      sva_s1f_marked <= 1'b0;
      sva_s2wcf_marked <= 1'b0;
      sva_ntf_marked <= 1'b0;
      sva_done_marked <= 1'b0;
      for (int c = 0; c < NUM_WALKERS; c++) sva_ctx[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_WALKERS; c++) begin
        if (alloc_take[c]) begin
          sva_mark[c] <= sva_take_mark;
          sva_ctx[c]  <= sva_take_req[MREQ_CTX_LSB+:CTX_W];
        end else if (sva_mark_now[c]) begin
          sva_mark[c] <= 1'b1;
        end
      end
      sva_s1f_marked <= s1_fill_pick && (sva_mark[s1_fill_sel] || sva_mark_now[s1_fill_sel]);
      sva_s2wcf_marked <= s2wc_fill_pick && (sva_mark[s2wc_fill_sel] || sva_mark_now[s2wc_fill_sel]);
      sva_ntf_marked <= ntlb_fill_pick && (sva_mark[ntlb_fill_sel] || sva_mark_now[ntlb_fill_sel]);
      sva_done_marked <= done_valid && (sva_mark[done_sel] || sva_mark_now[done_sel]);
    end
  end

  // Issue no walk-cache fill for a marked context
  a_walk_no_marked_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((s1_fill_valid && sva_s1f_marked) || (s2wc_fill_valid && sva_s2wcf_marked) ||
        (ntlb_fill_valid && sva_ntf_marked)));

  // Flag the result of a marked context, and of no other
  a_walk_marked_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wrsp_valid != '0) |-> (wrsp_rec[RREC_AO_LSB] == (sva_done_marked && !sva_done_cancel)));

  // Record whether each context was marked before its last walk-cache answer
  logic [NUM_WALKERS-1:0] sva_answer_marked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_answer_marked <= '0;
    end else begin
      for (int c = 0; c < NUM_WALKERS; c++) begin
        if (s1_take[c] || s2_take[c]) sva_answer_marked[c] <= sva_mark[c];
      end
    end
  end

  // Find a walk-cache hit that the engine uses in this cycle
  wire sva_eng_hit = (eng_ev == 2'd0 && eng_s1wc_use) ||
      (eng_ev == 2'd1 && (eng_ntlb_hit || eng_s2wc_hit));

  // Use no walk-cache hit that a context received after it was marked
  a_walk_marked_nocache :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(step_take[eng_ctx] && sva_answer_marked[eng_ctx] && sva_eng_hit));

  // A descriptor that marks a busy context also stales it. The walker relies
  // on this to hold back a translation or fill in that cycle with no mark yet.
  a_walk_mark_stales :
  assert property (@(posedge clk) disable iff (!rst_n) (&sva_mark_covered));

  // Answer a cancelled context with CANCELLED, and no other
  a_walk_cancel_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wrsp_valid != '0) |-> (sva_rsp_cancelled == sva_done_cancel));

  // Keep the other fields of a cancelled result at zero
  a_walk_cancel_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_rsp_cancelled |-> ((wrsp_rec & ~(111'((1 << EPOCH_W) - 1) << RREC_EPOCH_LSB)) ==
                             111'(STATUS_CANCELLED)));

  // Present no read or update of a context after its cancel cycle
  a_walk_cancel_no_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !sva_cancel[rd_ctx]);
  a_walk_cancel_no_update_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ad_valid |-> !sva_cancel[ad_ctx]);

  // Hand over no read or update after the cancel cycle
  a_walk_cancel_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_valid && rd_ready) |-> !sva_cancel[rd_ctx]);
  a_walk_cancel_no_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ad_valid && ad_ready) |-> !sva_cancel[ad_ctx]);

  // Send no walk-cache fill from a cancelled context
  a_walk_cancel_no_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((s1_fill_valid && sva_s1f_cancel) || (s2wc_fill_valid && sva_s2wcf_cancel) ||
        (ntlb_fill_valid && sva_ntf_cancel)));

  // Raise no error event with a cancelled result, and count every one
  a_walk_cancel_no_ras :
  assert property (@(posedge clk) disable iff (!rst_n) !(sva_rsp_cancelled && ras_valid));
  a_walk_cancel_count :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_count == sva_rsp_cancelled);

  // Outputs stay low in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_low :
      assert (wreq_ready == '0 && wrsp_valid == '0 && !rd_valid && !ad_valid && !cancel_valid &&
              !s1_lk_valid && !s2_lk_valid && !s1_fill_valid && !s2wc_fill_valid &&
              !ntlb_fill_valid && !inv_ack && !ras_valid && !cancel_count);
    end
  end

endmodule

bind pst_walk pst_walk_sva #(
    .NUM_SLICES (NUM_SLICES),
    .NUM_WALKERS(NUM_WALKERS)
) u_pst_walk_sva (
    .*,
    .fill_phase(u_ctl.ph_fill),
    .s1_fill_req(u_ctl.s1f_req),
    .idle_phase(u_ctl.ph_idle),
    .busy_stale(u_ctl.stale_hit),
    .s1_fill_pick(u_ctl.s1f_valid),
    .s1_fill_sel(u_ctl.s1f_sel),
    .s2wc_fill_pick(u_ctl.s2wcf_valid),
    .s2wc_fill_sel(u_ctl.s2wcf_sel),
    .ntlb_fill_pick(u_ctl.ntf_valid),
    .ntlb_fill_sel(u_ctl.ntf_sel),
    .eng_ev(u_step.st_ev),
    .eng_s1wc_use(u_step.step_s1_use),
    .eng_ntlb_hit(u_step.step_n_hit),
    .eng_s2wc_hit(u_step.step_w_hit)
);
