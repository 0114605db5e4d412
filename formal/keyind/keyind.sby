[tasks]
prove
reach
leak

[options]
prove: mode prove
prove: depth 2
leak: mode prove
leak: depth 2
reach: mode cover
reach: depth 40
prove: timeout 4800
leak: timeout 2400
reach: timeout 4000

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -f keyind.f --top ipk_keyind_miter
leak: read_slang -DSYNTHESIS -DFORMAL -f keyind.f --top ipk_keyind_miter
reach: read_slang -DSYNTHESIS -DFORMAL -DKEYIND_REACH -f keyind.f --top ipk_keyind_miter
script keyind_cut.ys

[files]
keyind.f
keyind_cut.ys
