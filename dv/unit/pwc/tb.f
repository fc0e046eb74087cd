+incdir+rtl/include
rtl/pst_pwc_store.v
rtl/pst_pwc.v
dv/sva/pst_pwc_sva.sv
dv/unit/pwc/tb_pwc.sv
