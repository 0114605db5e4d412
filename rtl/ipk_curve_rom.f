rtl/ipk_pkg.sv
rtl/core/ipk_curve_rom.sv
