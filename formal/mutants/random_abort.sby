# Row 32 (modulus_q set to ones on abort): a miter of the original and the mutant.
# k-induction proves, unbounded from reset and with no input assumptions, that every output
# of ipk_proto_random is equal in both designs in every cycle, together with the invariants
# in the miter that make it inductive. The reach task finds a sampled word taken after an
# abort with smtbmc within depth 20, so the proof is not vacuous.

[tasks]
miter
reach

[options]
miter: mode prove
miter: depth 4
reach: mode cover
reach: depth 20

[engines]
miter: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS ipk_pkg.sv ipk_proto_random_gold.sv ipk_proto_random_gate.sv ipk_proto_random_miter.sv --top ipk_proto_random_miter
prep -top ipk_proto_random_miter

[files]
ipk_pkg.sv
ipk_proto_random_gold.sv
ipk_proto_random_gate.sv
ipk_proto_random_miter.sv
