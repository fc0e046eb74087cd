+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/unit/walk
rtl/pst_walk_arb.v
rtl/pst_walk_chk.v
rtl/pst_walk_ctl.v
rtl/pst_walk_step.v
rtl/pst_walk_out.v
rtl/pst_walk.v
rtl/pst_pwc_store.v
rtl/pst_pwc.v
rtl/pst_adupd.v
rtl/pst_axi.v
dv/sva/pst_walk_sva.sv
dv/sva/pst_walk_once_sva.sv
dv/sva/pst_axi_sva.sv
dv/sva/pst_adupd_sva.sv
dv/tb/pst_tb_pkg.sv
dv/tb/pst_tb_axi_mem.sv
dv/unit/walk/walk_tb_pkg.sv
dv/unit/walk/tb_walk.sv
