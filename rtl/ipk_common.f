rtl/ipk_pkg.sv
rtl/common/ipk_fifo.sv
rtl/common/ipk_clock_gate.sv
rtl/common/ipk_reset_sync.sv
rtl/common/ipk_ram_1p.sv
rtl/common/ipk_common.sv
