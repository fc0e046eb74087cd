rtl/pst_rr_arb.v
dv/unit/arb/tb_rr_arb.sv
