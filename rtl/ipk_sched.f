rtl/ipk_pkg.sv
rtl/common/ipk_fifo.sv
rtl/core/ipk_curve_rom.sv
rtl/top/ipk_sched_arb.sv
rtl/top/ipk_sched_rom.sv
rtl/top/ipk_sched_decode.sv
rtl/top/ipk_sched_range.sv
rtl/top/ipk_sched_front.sv
rtl/top/ipk_sched_comp.sv
rtl/top/ipk_sched_ring.sv
rtl/top/ipk_sched_dispatch.sv
rtl/top/ipk_sched.sv
