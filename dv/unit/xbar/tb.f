+incdir+rtl/include
rtl/pst_xbar.v
dv/sva/pst_xbar_sva.sv
dv/sva/pst_xbar_once_sva.sv
dv/unit/xbar/tb_xbar.sv
