rtl/ipk_pkg.sv
rtl/core/ipk_ucode_rom.sv
rtl/core/ipk_seq_pkg.sv
rtl/core/ipk_seq_operand.sv
rtl/core/ipk_seq.sv
