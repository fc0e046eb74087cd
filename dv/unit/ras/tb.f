+incdir+rtl/include
rtl/pst_ras.v
dv/unit/ras/tb_ras.sv
