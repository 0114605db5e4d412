`verilator_config
// The clock-gate latch is the intended gating element
lint_off -rule LATCH -file "*/ipk_clock_gate.sv"
lint_off -rule COMBDLY -file "*/ipk_clock_gate.sv"
// Each build uses only part of the shared package
lint_off -rule UNUSEDPARAM -file "*/ipk_pkg.sv"
// Assertions sample the asynchronous reset in their disable condition
lint_off -rule SYNCASYNCNET
