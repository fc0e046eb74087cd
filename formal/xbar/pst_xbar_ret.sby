[tasks]
order
record
cover

[options]
order: mode prove
record: mode prove
cover: mode cover
cover: depth 14

[engines]
order: abc pdr
record: abc pdr
cover: smtbmc yices

[script]
order: read_verilog -sv -formal -DFORMAL_RET -I. pst_xbar.v pst_xbar_formal.sv
record: read_verilog -sv -formal -DFORMAL_RET -DFORMAL_REC -I. pst_xbar.v pst_xbar_formal.sv
cover: read_verilog -sv -formal -DFORMAL_RET -DFORMAL_COVER -I. pst_xbar.v pst_xbar_formal.sv
prep -top pst_xbar_formal
async2sync
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/pst_xbar.v
pst_xbar_formal.sv
../../rtl/include/pst_defs.vh
