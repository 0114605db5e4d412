rtl/ipk_pkg.sv
rtl/common/ipk_ram_1p.sv
rtl/common/ipk_clock_gate.sv
rtl/core/ipk_curve_rom.sv
rtl/core/ipk_ucode_rom.sv
rtl/core/ipk_seq_pkg.sv
rtl/core/ipk_seq_operand.sv
rtl/core/ipk_seq.sv
rtl/core/ipk_rf.sv
rtl/core/ipk_mul_pkg.sv
rtl/core/ipk_mul_adder.sv
rtl/core/ipk_mul_compressor.sv
rtl/core/ipk_mul_word.sv
rtl/core/ipk_mul_setup.sv
rtl/core/ipk_mul_lfsr.sv
rtl/core/ipk_mul_row.sv
rtl/core/ipk_mul_acc.sv
rtl/core/ipk_mul_ctx.sv
rtl/core/ipk_mul_out.sv
rtl/core/ipk_mul.sv
rtl/core/ipk_alu_setup.sv
rtl/core/ipk_alu_fold.sv
rtl/core/ipk_alu_fold_narrow.sv
rtl/core/ipk_alu_squarer.sv
rtl/core/ipk_alu.sv
rtl/core/ipk_chk.sv
rtl/core/ipk_proto_pkg.sv
rtl/core/ipk_proto_stage.sv
rtl/core/ipk_proto_copy.sv
rtl/core/ipk_proto_scalar.sv
rtl/core/ipk_proto_steps_verify.sv
rtl/core/ipk_proto_steps_verify_binary.sv
rtl/core/ipk_proto_steps_secret_prime.sv
rtl/core/ipk_proto_steps_secret_binary.sv
rtl/core/ipk_proto_steps_sign.sv
rtl/core/ipk_proto_steps_secret_edwards.sv
rtl/core/ipk_proto_steps_verify_edwards.sv
rtl/core/ipk_proto_random.sv
rtl/core/ipk_proto_steps.sv
rtl/core/ipk_proto_derive.sv
rtl/core/ipk_proto_setup.sv
rtl/core/ipk_proto_path.sv
rtl/core/ipk_proto_ctrl.sv
rtl/core/ipk_proto.sv
rtl/core/ipk_core.sv
