+incdir+rtl/include
rtl/pst_sram_1p.v
rtl/pst_csr.v
rtl/pst_l1tlb.v
rtl/pst_xbar.v
rtl/pst_l2slice.v
rtl/pst_walk.v
rtl/pst_pwc.v
rtl/pst_adupd.v
rtl/pst_axi.v
rtl/pst_sdn.v
rtl/pst_ras.v
rtl/pst_top.v
