+incdir+rtl/include
rtl/pst_csr.v
dv/sva/pst_apb_sva.sv
dv/unit/csr/tb_csr.sv
