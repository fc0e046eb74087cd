[tasks]
owned_one owned
once_one once
bound_one bound

[options]
mode prove
bound: depth 8

[engines]
owned: abc pdr
once: abc pdr
bound: smtbmc yices
bound: abc pdr

[script]
~bound: read_verilog -sv -formal -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv
once: chparam -set CHECK 1 pst_walk_formal
bound: read_slang -DPST_WALK_INTERNAL -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv --top pst_walk_formal -G CHECK=2
prep -top pst_walk_formal
bound: memory_map
bound: flatten
bound: techmap t:$shiftx
bound: setundef -anyseq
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
