# Cut the data paths of the elaborated miter and keep the cone of the checks
hierarchy -top ipk_keyind_miter
proc

# Cut points, listed with their reasons in doc/formal.rst
select -set cuts w:*.u_rf.rd_data_o w:*.u_mul.u_row.result_sum_o w:*.u_mul.u_row.result_carry_o w:*.u_mul.u_row.result_lookahead_o w:*.u_mul.u_acc.sum_o w:*.u_mul.u_acc.carry_o w:*.u_mul.u_acc.carry_in_o w:*.u_mul.u_acc.quotient_o w:*.u_mul.u_acc.high_o w:*.u_mul.u_out.current_data w:*.u_alu.u_squarer.square_o w:*.u_alu.work0 w:*.u_alu.work1 w:*.u_alu.out_use_work1 w:*.u_seq.*wr0_zero w:*.u_seq.*wr1_zero w:*.u_scalar.share1_q w:*.u_scalar.share1_word w:*.u_scalar.range_invalid_o w:*.u_stage.ram_rdata w:*.u_chk.error_o w:*.u_chk.status_o
select -assert-count 44 @cuts
cutpoint @cuts

# The microcode ROM becomes logic instead of a memory of flops
flatten
memory_collect
memory_map -rom-only
opt -fast

# Drop every cell outside the input cone of the assertion, assumptions and covers
opt_clean
select -set cone t:$check %ci*
delete @cone %n t:* %i t:$meminit* %d t:$mem* %d
opt_clean

# Any x left over becomes 0 in both copies, as in the synthesis flow, so the two copies stay
# alike wherever their inputs are. Variable part selects stay word-level shifts, which the SMT
# solvers take far better than their bit-level multiplexers.
prep -top ipk_keyind_miter
opt_expr -mux_undef
opt_clean
opt -fast -mux_undef
setundef -zero
