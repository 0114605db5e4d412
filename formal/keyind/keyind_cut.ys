# Elaborate the miter and cut the wide data paths
read_slang -DSYNTHESIS -DFORMAL -f keyind.f --top ipk_keyind_miter
hierarchy -top ipk_keyind_miter
proc
select -set cuts w:*.u_rf.rd_data_o w:*.u_mul.u_row.result_sum_o w:*.u_mul.u_row.result_carry_o w:*.u_mul.u_row.result_lookahead_o w:*.u_mul.u_acc.sum_o w:*.u_mul.u_acc.carry_o w:*.u_mul.u_acc.carry_in_o w:*.u_mul.u_acc.quotient_o w:*.u_mul.u_acc.high_o w:*.u_alu.u_squarer.square_o
select -assert-count 20 @cuts
cutpoint @cuts
opt_clean
prep -top ipk_keyind_miter
write_rtlil keyind.il
