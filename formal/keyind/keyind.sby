[tasks]
prove
reach
leak

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 100
leak: mode bmc
leak: skip 68
leak: depth 76
prove: timeout 1200
reach: timeout 4000
leak: timeout 2400

[engines]
prove: smtbmc bitwuzla
reach: smtbmc bitwuzla
leak: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -f keyind.f --top ipk_keyind_miter
leak: read_slang -DSYNTHESIS -DFORMAL -DKEYIND_FIXED_JOB -f keyind.f --top ipk_keyind_miter
reach: read_slang -DSYNTHESIS -DFORMAL -DKEYIND_FIXED_JOB -f keyind.f --top ipk_keyind_miter
script keyind_cut.ys

[files]
keyind.f
keyind_cut.ys
