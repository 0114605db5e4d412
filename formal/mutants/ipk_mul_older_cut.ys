# Cut the outputs of set-up, dummy generator, row, accumulator, output stage and first-digit
# trees in both copies
hierarchy -top ipk_mul_older_miter
proc
select -set cuts w:u_*.u_setup.busy_o w:u_*.u_setup.mode_o w:u_*.u_setup.field_modulus_o w:u_*.u_setup.order_modulus_o w:u_*.u_setup.derived_o w:u_*.u_setup.seed_valid_o w:u_*.u_setup.seed_o w:u_*.u_lfsr.digit_o w:u_*.u_lfsr.chunk_o w:u_*.u_row.inflight_valid_o w:u_*.u_row.inflight_tag_o w:u_*.u_row.result_valid_o w:u_*.u_row.result_tag_o w:u_*.u_row.result_sum_o w:u_*.u_row.result_carry_o w:u_*.u_row.result_lookahead_o w:u_*.u_acc.sum_o w:u_*.u_acc.carry_o w:u_*.u_acc.carry_in_o w:u_*.u_acc.quotient_o w:u_*.u_acc.high_o w:u_*.u_out.rsp_valid_o w:u_*.u_out.rsp_o w:u_*.u_out.emit_done_o w:u_*.first_word_tree w:u_*.first_quotient_tree
select -assert-count 52 @cuts
cutpoint @cuts

# Any x left over becomes 0 in both copies, and a read past the end of a vector reads 0
prep -top ipk_mul_older_miter
techmap -map shiftx_zero.v t:$shiftx
setundef -zero
opt_clean
