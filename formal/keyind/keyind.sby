[tasks]
prove
reach

[options]
prove: mode bmc
reach: mode cover
depth 24
timeout 420

[engines]
smtbmc bitwuzla

[script]
read_rtlil keyind.il

[files]
keyind.il
