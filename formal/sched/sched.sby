[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
prove: timeout 900
cover: timeout 900

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -f sched.f --top ipk_sched_dispatch_formal
prep -top ipk_sched_dispatch_formal

[files]
sched.f
