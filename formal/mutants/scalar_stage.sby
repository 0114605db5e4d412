# Row 40 (stage_word_q set to ones by a clear): a miter of the original and the mutant scalar
# register with the set-up bus free. k-induction proves, unbounded from reset and with no
# input assumptions, that every output of ipk_proto_scalar is equal in both designs in every
# cycle, together with the invariants in the miter that make it inductive. The reach task finds
# the two stage words differing, so the two copies are not the same design. A read past the
# end of a vector, which the RTL leaves undefined, reads zero in both copies.

[tasks]
miter
reach

[options]
miter: mode prove
miter: depth 2
reach: mode cover
reach: depth 4

[engines]
miter: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS ipk_pkg.sv ipk_proto_scalar_gold.sv ipk_proto_scalar_gate.sv ipk_proto_scalar_stage_miter.sv --top ipk_proto_scalar_stage_miter
prep -top ipk_proto_scalar_stage_miter
techmap -map shiftx_zero.v t:$shiftx
setundef -zero
opt_clean

[files]
shiftx_zero.v
ipk_pkg.sv
ipk_proto_scalar_gold.sv
ipk_proto_scalar_gate.sv
ipk_proto_scalar_stage_miter.sv
