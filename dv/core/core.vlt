`verilator_config
// Fault injection, zeroize checks and the share watch reach into these registers
public_flat_rw -module "ipk_proto" -var "ctrl_parity_q"
public_flat_rd -module "ipk_rf" -var "storage"
public_flat_rd -module "ipk_proto_scalar" -var "share0_q"
public_flat_rd -module "ipk_proto_scalar" -var "share1_q"
public_flat_rd -module "ipk_proto_scalar" -var "key0_q"
public_flat_rd -module "ipk_proto_scalar" -var "key1_q"
public_flat_rd -module "ipk_proto_path" -var "mask_q"
public_flat_rd -module "ipk_proto_path" -var "key_word_q"
public_flat_rd -module "ipk_proto_path" -var "key_mask_q"
public_flat_rw -module "ipk_seq" -var "pc_parity_q"
public_flat_rw -module "ipk_chk" -var "state_parity_q"
public_flat_rw -module "ipk_proto_stage" -var "bank_parity_q"
public_flat_rw -module "ipk_proto_copy" -var "control_parity_q"
public_flat_rw -module "ipk_proto_random" -var "parity_q"
// The cover points read a few fields of the control register and of done
lint_off -rule UNUSEDSIGNAL -file "*dv/cover/ipk_proto_cover.sv"
