# Row 43 (the result after the first flags of a signature compare set to one): a miter of the
# original and the mutant. k-induction proves, unbounded from reset and with no input
# assumptions, that every output of ipk_chk is equal in both designs in every cycle, together
# with the invariants in the miter that make it inductive. The reach task finds the two results
# differing when a close or the next flags meet them, so the two copies are not the same
# design.

[tasks]
miter
reach

[options]
miter: mode prove
miter: depth 1
reach: mode cover
reach: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS ipk_pkg.sv ipk_chk_gold.sv ipk_chk_gate.sv ipk_chk_compare_miter.sv --top ipk_chk_compare_miter
prep -top ipk_chk_compare_miter

[files]
ipk_pkg.sv
ipk_chk_gold.sv
ipk_chk_gate.sv
ipk_chk_compare_miter.sv
