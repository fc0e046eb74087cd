+incdir+rtl/include
+incdir+dv/tb
dv/tb/pst_tb_pkg.sv
dv/tb/pst_tb_axi_mem.sv
dv/tb/tb_env.sv
