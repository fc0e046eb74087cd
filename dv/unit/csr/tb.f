+incdir+rtl/include
rtl/pst_csr.v
dv/sva/pst_apb_sva.sv
dv/unit/csr/tb_csr.sv
rtl/pst_ras.v
dv/unit/csr/tb_cancel_count.sv
