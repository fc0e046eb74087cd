// APB4 protocol checker

module pst_apb_sva (
    input clk,
    input rst_n,
    input apb_psel,
    input apb_penable,
    input apb_pwrite,
    input [11:0] apb_paddr,
    input [31:0] apb_pwdata,
    input [3:0] apb_pstrb,
    input [2:0] apb_pprot,
    input [31:0] apb_prdata,
    input apb_pready,
    input apb_pslverr
);

  wire setup = apb_psel && !apb_penable;
  wire access = apb_psel && apb_penable;
  wire done = access && apb_pready;

  // Requester rules
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel)
  else $error("pst_apb_sva: PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else $error("pst_apb_sva: setup phase not followed by an access phase");

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !apb_penable)
  else $error("pst_apb_sva: PENABLE held after a completed transfer");

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pstrb
  ) && $stable(
      apb_pprot
  ) && (!apb_pwrite || $stable(
      apb_pwdata
  )))
  else $error("pst_apb_sva: transfer changed during its access phase");

  a_read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_pwrite |-> apb_pstrb == 4'h0)
  else $error("pst_apb_sva: PSTRB set on a read");

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({apb_psel, apb_penable}))
  else $error("pst_apb_sva: PSEL or PENABLE unknown");

  // Completer rules
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> apb_pready)
  else $error("pst_apb_sva: wait state inserted");

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> done)
  else $error("pst_apb_sva: PSLVERR outside a completing access phase");

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) done && !apb_pwrite |-> !$isunknown(
      {apb_prdata, apb_pslverr}
  ))
  else $error("pst_apb_sva: read data unknown");

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else $error("pst_apb_sva: PREADY high in reset");

endmodule
