rtl/ipk_pkg.sv
rtl/core/ipk_chk.sv
