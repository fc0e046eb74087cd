// Walk-cache checker

module pst_pwc_sva (
    clk,
    rst_n,
    s1_lk_valid,
    s2_lk_valid,
    s1_rsp,
    s2_rsp,
    sdn_bc_valid,
    sdn_bc_last,
    inv_ack,
    ras_valid,
    ras_event,
    ras_count
);

  `include "pst_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s1_lk_valid;
  input logic s2_lk_valid;
  input logic [S1R_W_TOTAL-1:0] s1_rsp;
  input logic [S2R_W_TOTAL-1:0] s2_rsp;
  input logic sdn_bc_valid;
  input logic sdn_bc_last;
  input logic inv_ack;
  input logic ras_valid;
  input logic [RASE_W-1:0] ras_event;
  input logic [RAS_NUM_W-1:0] ras_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!inv_ack && !ras_valid)
      else $error("pst_pwc_sva: acknowledge or event high in reset");
    end
  end

  // Answers only for lookups issued PWC_LAT cycles before
  a_s1_hit_issued :
  assert property (@(posedge clk) disable iff (!rst_n) s1_rsp[S1R_HIT_LSB] |-> $past(
      s1_lk_valid, PWC_LAT
  ));
  a_ntlb_hit_issued :
  assert property (@(posedge clk) disable iff (!rst_n) s2_rsp[S2R_NHIT_LSB] |-> $past(
      s2_lk_valid, PWC_LAT
  ));
  a_s2wc_hit_issued :
  assert property (@(posedge clk) disable iff (!rst_n) s2_rsp[S2R_WHIT_LSB] |-> $past(
      s2_lk_valid, PWC_LAT
  ));

  // Parity events only PWC_LAT cycles after a lookup
  a_ras_issued :
  assert property (@(posedge clk) disable iff (!rst_n) ras_valid |-> $past(
      s1_lk_valid || s2_lk_valid, PWC_LAT
  ));

  // One acknowledgment per batch, after its last descriptor
  a_ack_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) inv_ack |-> $past(
      sdn_bc_valid && sdn_bc_last
  ));

  // Only parity events
  a_ras_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    ras_valid |-> ras_event[RASE_CLASS_LSB+:RAS_CLASS_W] == RAS_PWC_PARITY);

  // A count with every event and none without
  a_ras_count :
  assert property (@(posedge clk) disable iff (!rst_n) ras_valid == (ras_count != 0));

endmodule

bind pst_pwc pst_pwc_sva u_pst_pwc_sva (.*);
