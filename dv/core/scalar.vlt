`verilator_config
// The scalar register testbench forces the parity flop to see the error output
lint_off -rule MULTIDRIVEN -file "*/ipk_proto_scalar.sv" -match "*parity_q*"
