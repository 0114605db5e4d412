`verilator_config
// Fault injection and zeroize checks of the top-level tests reach into these registers
public_flat_rw -module "ipk_seq" -var "pc_q"
public_flat_rw -module "ipk_seq" -var "call_q"
public_flat_rw -module "ipk_seq" -var "stack_q"
public_flat_rw -module "ipk_seq" -var "stack_ptr_q"
public_flat_rw -module "ipk_seq" -var "counter_q"
public_flat_rw -module "ipk_proto" -var "ctrl_q"
public_flat_rd -module "ipk_proto" -var "busy_o"
public_flat_rw -module "ipk_proto_setup" -var "setup_q"
public_flat_rw -module "ipk_proto_setup" -var "derive_mode_q"
public_flat_rw -module "ipk_proto_copy" -var "cmd_q"
public_flat_rw -module "ipk_proto_copy" -var "busy_q"
public_flat_rw -module "ipk_proto_stage" -var "bank_q"
public_flat_rw -module "ipk_proto_scalar" -var "exponent_p_q"
public_flat_rw -module "ipk_proto_scalar" -var "exponent_n_q"
public_flat_rw -module "ipk_proto_scalar" -var "ctrl_q"
public_flat_rd -module "ipk_proto_scalar" -var "share0_q"
public_flat_rd -module "ipk_proto_scalar" -var "share1_q"
public_flat_rw -module "ipk_chk" -var "state_q"
public_flat_rw -module "ipk_chk" -var "mode_q"
public_flat_rw -module "ipk_rf" -var "storage"
public_flat_rd -module "ipk_ram_1p" -var "storage"
public_flat_rd -module "ipk_keys" -var "state"
public_flat_rd -module "ipk_alu" -var "work0_q"
public_flat_rd -module "ipk_alu" -var "work1_q"
public_flat_rd -module "ipk_mul_acc" -var "sum"
public_flat_rd -module "ipk_mul_acc" -var "carry"
