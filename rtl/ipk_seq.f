rtl/ipk_pkg.sv
rtl/core/ipk_ucode_rom.sv
rtl/core/ipk_seq.sv
