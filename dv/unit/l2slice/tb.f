+incdir+rtl/include
rtl/pst_sram_1p.v
rtl/pst_l2_check.v
rtl/pst_l2_inv.v
rtl/pst_rr_arb.v
rtl/pst_l2_mshr.v
rtl/pst_l2slice.v
rtl/pst_xbar.v
dv/sva/pst_l2slice_sva.sv
dv/sva/pst_l2_dupway_sva.sv
dv/sva/pst_l2_mshr_sva.sv
dv/sva/pst_l2_cancel_sva.sv
dv/sva/pst_xbar_sva.sv
dv/sva/pst_xbar_once_sva.sv
dv/unit/l2slice/tb_l2slice.sv
dv/unit/l2slice/tb_l2sys.sv
