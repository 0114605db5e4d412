rtl/ipk_pkg.sv
rtl/common/ipk_ram_1p.sv
rtl/core/ipk_proto_pkg.sv
rtl/core/ipk_proto_stage.sv
rtl/core/ipk_proto_copy.sv
rtl/core/ipk_proto_scalar.sv
rtl/core/ipk_proto_steps_verify.sv
rtl/core/ipk_proto_steps_verify_binary.sv
rtl/core/ipk_proto_steps_secret_prime.sv
rtl/core/ipk_proto_steps_secret_binary.sv
rtl/core/ipk_proto_steps_sign.sv
rtl/core/ipk_proto_steps_secret_edwards.sv
rtl/core/ipk_proto_steps_verify_edwards.sv
rtl/core/ipk_proto_random.sv
rtl/core/ipk_proto_steps.sv
rtl/core/ipk_proto_derive.sv
rtl/core/ipk_proto_setup.sv
rtl/core/ipk_proto_path.sv
rtl/core/ipk_proto_ctrl.sv
rtl/core/ipk_proto.sv
