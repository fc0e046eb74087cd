[tasks]
deliver
credit
fair

[options]
deliver: mode prove
deliver: depth 4
credit: mode prove
fair: mode prove

[engines]
deliver: smtbmc yices
credit: abc pdr
fair: abc pdr

[script]
deliver: read_verilog -sv -formal -DFORMAL_REQ -DFORMAL_DELIVER -I. pst_xbar.v pst_xbar_formal.sv
credit: read_verilog -sv -formal -DFORMAL_REQ -I. pst_xbar.v pst_xbar_formal.sv
fair: read_verilog -sv -formal -DFORMAL_REQ -DFORMAL_FAIR -I. pst_xbar.v pst_xbar_formal.sv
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
