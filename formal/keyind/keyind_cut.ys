# Elaborate the miter, cut the data paths and keep the cone of the checks
read_slang -DSYNTHESIS -DFORMAL -f keyind.f --top ipk_keyind_miter
hierarchy -top ipk_keyind_miter
proc

# Cut points, listed with their reasons in doc/formal.rst
select -set cuts w:*.u_rf.rd_data_o w:*.u_mul.u_row.result_sum_o w:*.u_mul.u_row.result_carry_o w:*.u_mul.u_row.result_lookahead_o w:*.u_mul.u_acc.sum_o w:*.u_mul.u_acc.carry_o w:*.u_mul.u_acc.carry_in_o w:*.u_mul.u_acc.quotient_o w:*.u_mul.u_acc.high_o w:*.u_mul.u_out.current_data w:*.u_alu.u_squarer.square_o w:*.u_alu.work0 w:*.u_alu.work1 w:*.u_alu.out_use_work1 w:*.u_seq.*wr0_zero w:*.u_seq.*wr1_zero w:*.u_scalar.share1_q w:*.u_scalar.share1_word w:*.u_scalar.blind_chunk w:*.u_scalar.mask_chunk
select -assert-count 40 @cuts
cutpoint @cuts

# The microcode ROM becomes logic, so the AIG flow does not turn its words into flops
flatten
memory_collect
memory_map -rom-only
opt -fast

# Drop every cell outside the input cone of the assertion, assumptions and covers
opt_clean
select -set cone t:$check %ci*
delete @cone %n t:* %i t:$meminit* %d t:$mem* %d
opt_clean

# Variable part selects, writes included, come out of the front end as shifts by a 34-bit
# signed amount. Map them here and drop their out-of-range x inputs, which takes their
# multiplexers down about tenfold. Any x left over becomes 0 in both copies, as in the
# synthesis flow, so the two copies stay alike wherever their inputs are.
prep -top ipk_keyind_miter
techmap t:$shiftx t:$shift
opt_expr -mux_undef
opt_clean
opt -fast -mux_undef
setundef -zero
write_rtlil keyind.il
