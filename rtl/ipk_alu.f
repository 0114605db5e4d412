rtl/ipk_pkg.sv
rtl/core/ipk_alu_setup.sv
rtl/core/ipk_alu_fold.sv
rtl/core/ipk_alu_fold_narrow.sv
rtl/core/ipk_alu_squarer.sv
rtl/core/ipk_alu.sv
