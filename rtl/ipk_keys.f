rtl/ipk_pkg.sv
rtl/common/ipk_ram_1p.sv
rtl/top/ipk_keys_sweep.sv
rtl/top/ipk_keys.sv
