# ipk_host at two rings. The prove task is unbounded (abc pdr). The reach task must find
# every cover within depth 16, so a vacuous proof fails.

[tasks]
prove
reach

[options]
prove: mode prove
prove: timeout 600
reach: mode cover
reach: timeout 600
reach: depth 16

[engines]
prove: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -f host.f --top ipk_host_check
prep -top ipk_host_check

[files]
host.f
