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
rtl/common/ipk_fifo.sv
rtl/common/ipk_ram_2p.sv
rtl/top/ipk_dma_split.sv
rtl/top/ipk_dma_rd.sv
rtl/top/ipk_dma_wr.sv
rtl/top/ipk_dma.sv
rtl/top/ipk_keys_sweep.sv
rtl/top/ipk_keys.sv
rtl/top/ipk_rng.sv
rtl/top/ipk_host_axil.sv
rtl/top/ipk_host.sv
rtl/top/ipk_sched_arb.sv
rtl/top/ipk_sched_rom.sv
rtl/top/ipk_sched_decode.sv
rtl/top/ipk_sched_range.sv
rtl/top/ipk_sched_front.sv
rtl/top/ipk_sched_comp.sv
rtl/top/ipk_sched_ring.sv
rtl/top/ipk_sched_dispatch.sv
rtl/top/ipk_sched.sv
rtl/common/ipk_reset_sync.sv
rtl/top/ipk_top.sv
