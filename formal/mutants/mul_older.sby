# Row 15 (older set to ones by a zeroize), in two steps.
# The lemma task proves with abc pdr, unbounded from reset and with no input assumptions, that
# the issue arbiter of the original ipk_mul reads older only when older was written after the
# last zeroize. The miter task then proves by k-induction that every ipk_mul output is equal
# in original and mutant in every cycle, taking that lemma as an assumption on the original.
# The outputs of set-up, dummy generator, row, accumulator and output stage are cut in the
# miter (ipk_mul_older_cut.ys and ipk_mul_older_miter.sv). The reach task finds an arbiter
# read of older after a zeroize in the miter with smtbmc, so the assumptions leave the read
# reachable. A read past the end of a vector, which the RTL leaves undefined, reads zero in
# both copies of the miter.

[tasks]
lemma original
miter paired
miter_reach paired

[options]
lemma: mode prove
miter: mode prove
miter: depth 1
miter_reach: mode cover
miter_reach: depth 20

[engines]
lemma: abc pdr
miter: smtbmc bitwuzla
miter_reach: smtbmc bitwuzla

[script]
original: read_slang -DSYNTHESIS -f gold.f ipk_mul_older_lemma.sv ipk_mul_older_check.sv --top ipk_mul_older_check
original: prep -top ipk_mul_older_check
paired: read_slang -DSYNTHESIS -f parts.f ipk_mul_gold.sv ipk_mul_gate.sv ipk_mul_older_lemma.sv ipk_mul_older_miter.sv --top ipk_mul_older_miter
paired: script ipk_mul_older_cut.ys

[files]
gold.f
parts.f
ipk_mul_older_lemma.sv
ipk_mul_older_check.sv
ipk_mul_gold.sv
ipk_mul_gate.sv
ipk_mul_older_miter.sv
shiftx_zero.v
ipk_mul_older_cut.ys
