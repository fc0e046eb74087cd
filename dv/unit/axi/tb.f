+incdir+rtl/include
+incdir+dv/tb
rtl/pst_axi.v
rtl/pst_adupd.v
dv/sva/pst_axi_sva.sv
dv/sva/pst_adupd_sva.sv
dv/tb/pst_tb_pkg.sv
dv/tb/pst_tb_axi_mem.sv
dv/unit/axi/tb_axi.sv
