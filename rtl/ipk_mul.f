rtl/ipk_pkg.sv
rtl/common/ipk_clock_gate.sv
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
