`verilator_config
// The check unit testbench forces the mode parity flop to upset the curve mode
lint_off -rule MULTIDRIVEN -file "*/ipk_chk.sv" -match "*mode_parity_q*"
