rtl/ipk_pkg.sv
rtl/common/ipk_clock_gate.sv
rtl/core/ipk_rf.sv
