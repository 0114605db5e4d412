# AXI4-Lite subordinate rules of ipk_host_axil, unbounded with abc pdr
[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 12
timeout 300

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DSYNTHESIS -f axil.f --top ipk_host_axil_check
prep -top ipk_host_axil_check

[files]
axil.f
