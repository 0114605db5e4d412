# ipk_dma against AXI4 subordinate and client models. Anything but PASS in a task fails make formal-dma.
[tasks]
read_ports
read_order
read_reach
write_ports
write_reach
bounds
bounds_reach

[options]
read_ports: mode prove
read_ports: depth 3
read_order: mode bmc
read_order: depth 12
read_reach: mode cover
read_reach: depth 20
write_ports: mode bmc
write_ports: depth 12
write_reach: mode cover
write_reach: depth 20
bounds: mode bmc
bounds: depth 10
bounds_reach: mode cover
bounds_reach: depth 20
timeout 1800

[engines]
read_ports: smtbmc yices
read_order: smtbmc yices
read_reach: smtbmc yices
write_ports: smtbmc yices
write_reach: smtbmc yices
bounds: smtbmc yices
bounds_reach: smtbmc yices

[script]
read_ports: read_slang -DSYNTHESIS -f dma.f --top ipk_dma_read_check
read_order: read_slang -DSYNTHESIS -DDMA_CLIENT -f dma.f --top ipk_dma_read_check
read_reach: read_slang -DSYNTHESIS -DDMA_CLIENT -f dma.f --top ipk_dma_read_check
write_ports: read_slang -DSYNTHESIS -f dma.f --top ipk_dma_write_check
write_reach: read_slang -DSYNTHESIS -f dma.f --top ipk_dma_write_check
bounds: read_slang -DSYNTHESIS -DDMA_BOUNDS -f dma.f --top ipk_dma_write_check
bounds_reach: read_slang -DSYNTHESIS -DDMA_BOUNDS -f dma.f --top ipk_dma_write_check
read_ports: prep -top ipk_dma_read_check
read_order: prep -top ipk_dma_read_check
read_reach: prep -top ipk_dma_read_check
write_ports: prep -top ipk_dma_write_check
write_reach: prep -top ipk_dma_write_check
bounds: prep -top ipk_dma_write_check
bounds_reach: prep -top ipk_dma_write_check

[files]
dma.f
