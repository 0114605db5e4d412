# Row 22 (borrow_p_q set to one by reset): a miter of the original and the mutant scalar
# register, both fed by the one curve set-up that drives the set-up bus in ipk_proto.
# k-induction proves, unbounded from reset and with no input assumptions, that every output
# of ipk_proto_scalar is equal in both designs in every cycle, together with the invariants
# in the miter that make it inductive. The reach task finds a word of p above word 0, the
# only write that reads the borrow, with smtbmc within depth 12, so the proof is not vacuous.
# A read past the end of a vector, which the RTL leaves undefined, reads zero in both copies.

[tasks]
miter
reach

[options]
miter: mode prove
miter: depth 2
reach: mode cover
reach: depth 12

[engines]
miter: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS ipk_pkg.sv ipk_proto_derive.sv ipk_proto_setup.sv ipk_proto_scalar_gold.sv ipk_proto_scalar_gate.sv ipk_proto_scalar_miter.sv --top ipk_proto_scalar_miter
prep -top ipk_proto_scalar_miter
techmap -map shiftx_zero.v t:$shiftx
setundef -zero
opt_clean

[files]
shiftx_zero.v
ipk_pkg.sv
ipk_proto_derive.sv
ipk_proto_setup.sv
ipk_proto_scalar_gold.sv
ipk_proto_scalar_gate.sv
ipk_proto_scalar_miter.sv
