[tasks]
owned_two owned
once_two once
bound_two bound
fill_two fill
cancel_two cancel

[options]
mode prove
depth 8

[engines]
smtbmc yices
# Turn off the anytime schedule that SymbiYosys gives pdr, with which deep traces took longer to find
abc pdr -l

[script]
owned: read_slang -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv --top pst_walk_formal -G CHECK=0 -G NUM_SLICES=2
once: read_slang -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv --top pst_walk_formal -G CHECK=1 -G NUM_SLICES=2
bound: read_slang -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv --top pst_walk_formal -G CHECK=2 -G NUM_SLICES=2
fill: read_slang -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv --top pst_walk_formal -G CHECK=4 -G NUM_SLICES=2
cancel: read_slang -I. pst_walk_arb.v pst_walk_chk.v pst_walk_ctl.v pst_walk_step.v pst_walk_out.v pst_walk.v pst_walk_formal.sv --top pst_walk_formal -G CHECK=5 -G NUM_SLICES=2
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
