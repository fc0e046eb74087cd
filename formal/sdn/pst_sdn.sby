[tasks]
safety
bound
cover

[options]
safety: mode prove
bound: mode prove
cover: mode cover
cover: depth 40

[engines]
safety: abc pdr
bound: abc pdr
cover: smtbmc yices

[script]
safety: read_verilog -sv -formal -I. pst_sdn.v pst_sdn_formal.sv
bound: read_verilog -sv -formal -DFORMAL_BOUND -I. pst_sdn.v pst_sdn_formal.sv
cover: read_verilog -sv -formal -DFORMAL_COVER -I. pst_sdn.v pst_sdn_formal.sv
prep -top pst_sdn_formal
async2sync

[files]
../../rtl/pst_sdn.v
pst_sdn_formal.sv
../../rtl/include/pst_defs.vh
