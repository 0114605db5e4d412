# ipk_keys at two slots and two cores. The prove task is unbounded (abc pdr). The reach
# task must find both covers within depth 48, so a vacuous proof fails.

[tasks]
prove
reach

[options]
prove: mode prove
prove: timeout 1800
reach: mode cover
reach: timeout 1800
reach: depth 48

[engines]
prove: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -f keys.f --top ipk_keys_check
prep -top ipk_keys_check

[files]
keys.f
