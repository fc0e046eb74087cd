# Equivalence of mutation row 57 (rtl/pst_walk_chk.v, reserved term of the guest leaf)
# scripts/mutants.py runs this from a folder holding the original files under
# gold/ and the mutated copy under rtl/.

[gold]
read_slang -I gold/include --top pst_walk_step gold/pst_walk_step.v gold/pst_walk_chk.v
prep -top pst_walk_step
flatten
memory_map
opt_clean

[gate]
read_slang -I rtl/include --top pst_walk_step rtl/pst_walk_step.v rtl/pst_walk_chk.v
prep -top pst_walk_step
flatten
memory_map
opt_clean

# The guest leaf flag of the checker is read only for stage-2 reads, which use
# the host format, so the two copies differ inside the checker only
[match pst_walk_step]
gold-nomatch u_chk.*
gold-nomatch step_leaf

[strategy sat]
use sat
depth 1
