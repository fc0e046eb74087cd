[tasks]
own
once
page
bound
bound_cover
cover

[options]
own: mode prove
once: mode prove
once: depth 12
page: mode prove
page: depth 6
bound: mode prove
bound: depth 5
bound_cover: mode cover
bound_cover: depth 23
cover: mode cover
cover: depth 20

[engines]
own: abc pdr
once: smtbmc yices
page: smtbmc yices
bound: smtbmc yices
# Keep pdr beside the induction for bugs deeper than its base case, which
# ends before an MSHR can first be released
bound: abc pdr
bound_cover: smtbmc boolector
cover: smtbmc boolector

[script]
own: read_slang -I. -DFORMAL_OWN pst_l2_mshr.v pst_rr_arb.v pst_mshr_formal.sv --top pst_mshr_formal
once: read_slang -I. -DFORMAL_ANSWER pst_l2_mshr.v pst_rr_arb.v pst_mshr_formal.sv --top pst_mshr_formal
page: read_slang -I. -DFORMAL_ANSWER -DFORMAL_PAGE pst_l2_mshr.v pst_rr_arb.v pst_mshr_formal.sv --top pst_mshr_formal
bound: read_slang -I. -DFORMAL_BOUND pst_l2_mshr.v pst_rr_arb.v pst_mshr_formal.sv --top pst_mshr_formal
bound_cover: read_slang -I. -DFORMAL_BOUND -DFORMAL_REACH pst_l2_mshr.v pst_rr_arb.v pst_mshr_formal.sv --top pst_mshr_formal
cover: read_slang -I. -DFORMAL_COVER pst_l2_mshr.v pst_rr_arb.v pst_mshr_formal.sv --top pst_mshr_formal
prep -top pst_mshr_formal
# Map the waiter arrays to flops, because a collected memory cell joins the
# read of the forward pick with the reads of every waiter's orphan bit into
# a false loop
memory_map
async2sync
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/pst_l2_mshr.v
../../rtl/pst_rr_arb.v
pst_mshr_formal.sv
../../rtl/include/pst_defs.vh
../../rtl/include/pst_inv_match.vh
../../rtl/include/pst_access.vh
