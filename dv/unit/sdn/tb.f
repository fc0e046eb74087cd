+incdir+rtl/include
rtl/pst_sdn.v
dv/sva/pst_sdn_sva.sv
dv/unit/sdn/tb_sdn.sv
