[tasks]
owned_one owned
once_one once
bound_one bound

[options]
owned: mode prove
once: mode prove
bound: mode bmc
bound: depth 60

[engines]
owned: abc pdr
once: abc pdr
bound: abc bmc3

[script]
read_verilog -sv -formal -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv
once: chparam -set CHECK 1 pst_walk_formal
bound: chparam -set CHECK 2 pst_walk_formal
prep -top pst_walk_formal
async2sync
setundef -init -zero

[files]
../../rtl/pst_walk_arb.v
../../rtl/pst_walk_chk.v
../../rtl/pst_walk_ctl.v
../../rtl/pst_walk_step.v
../../rtl/pst_walk_out.v
../../rtl/pst_walk.v
pst_walk_formal.sv
../../rtl/include/pst_defs.vh
../../rtl/include/pst_inv_match.vh
