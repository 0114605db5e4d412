# Row 15 (older after zeroize): an invariant proof, not a miter of the two designs.
# abc pdr proves, unbounded and with no input assumptions after reset, on the original
# and on the mutant, that the issue arbiter reads older only when older was written
# after the last zeroize. Nothing else reads older. The reach task finds such a read
# after a zeroize with smtbmc within depth 40, so the proof is not vacuous.

[tasks]
original
mutant
reach

[options]
original: mode prove
mutant: mode prove
reach: mode cover
reach: depth 40

[engines]
original: abc pdr
mutant: abc pdr
reach: smtbmc bitwuzla

[script]
original: read_slang -DSYNTHESIS -f gold.f ipk_mul_older_check.sv --top ipk_mul_older_check
mutant: read_slang -DSYNTHESIS -f gate.f ipk_mul_older_check.sv --top ipk_mul_older_check
reach: read_slang -DSYNTHESIS -f gold.f ipk_mul_older_check.sv --top ipk_mul_older_check
prep -top ipk_mul_older_check

[files]
gold.f
gate.f
ipk_mul_older_check.sv
