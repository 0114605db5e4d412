[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 64
timeout 1200

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_rtlil keyind.il

[files]
keyind.il
