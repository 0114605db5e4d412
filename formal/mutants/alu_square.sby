# Row 10 (out_square set to one by reset): a miter of the original and the mutant with the
# squarer as one shared black box. k-induction proves, unbounded from reset and with no input
# assumptions, that every output of ipk_alu is equal in both designs in every cycle, rsp_o
# while rsp_valid_o is high, together with the invariants in the miter that make it
# inductive. The reach task finds the mutated flop differing after reset with smtbmc, so the
# two copies are not the same design.

[tasks]
miter
reach

[options]
miter: mode prove
miter: depth 1
reach: mode cover
reach: depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --empty-blackboxes ipk_pkg.sv ipk_alu_squarer_box.sv ipk_alu_setup.sv ipk_alu_fold.sv ipk_alu_fold_narrow.sv ipk_alu_gold.sv ipk_alu_gate.sv ipk_alu_square_miter.sv --top ipk_alu_square_miter
prep -top ipk_alu_square_miter
cutpoint -blackbox

[files]
ipk_pkg.sv
ipk_alu_squarer_box.sv
ipk_alu_setup.sv
ipk_alu_fold.sv
ipk_alu_fold_narrow.sv
ipk_alu_gold.sv
ipk_alu_gate.sv
ipk_alu_square_miter.sv
