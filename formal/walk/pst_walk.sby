[tasks]
owned_one owned
once_one once
bound_one bound
fill_one fill
cancel_one cancel
reach_one reach

[options]
~reach: mode prove
~reach: depth 8
reach: mode cover
reach: depth 24

[engines]
smtbmc yices
# Turn off the anytime schedule that SymbiYosys gives pdr, with which deep traces took longer to find
~reach: abc pdr -l

[script]
owned: read_slang -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv --top pst_walk_formal -G CHECK=0
once: read_slang -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv --top pst_walk_formal -G CHECK=1
bound: read_slang -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv --top pst_walk_formal -G CHECK=2
fill: read_slang -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv --top pst_walk_formal -G CHECK=4
cancel: read_slang -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv --top pst_walk_formal -G CHECK=5
reach: read_slang -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv --top pst_walk_formal -G CHECK=3
prep -top pst_walk_formal
memory_map
flatten
techmap t:$shiftx
setundef -anyseq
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
