+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/top
-y rtl
-f rtl/pst_full.f
+incdir+dv/sva
dv/tb/pst_tb_pkg.sv
dv/tb/pst_tb_axi_mem.sv
dv/sva/pst_top_sva.sv
dv/sva/pst_l2_dupway_sva.sv
dv/sva/pst_l2_cancel_sva.sv
dv/sva/pst_nostale_sva.sv
dv/sva/pst_walk_once_sva.sv
dv/sva/pst_walk_sva.sv
dv/tb/pst_tb_flip.sv
dv/tb/pst_tb_flip_entry.sv
dv/top/tb_top.sv
