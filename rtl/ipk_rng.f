rtl/ipk_pkg.sv
rtl/common/ipk_fifo.sv
rtl/top/ipk_rng.sv
