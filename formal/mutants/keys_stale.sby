# Row 5 (pipe_stale set to one by reset): a miter of the original and the mutant with the
# key RAM as one shared black box. k-induction proves, unbounded from reset and with no input
# assumptions, that every output of ipk_keys is equal in both designs in every cycle,
# together with the invariants in the miter that make it inductive. The reach task finds the
# mutated flop differing after reset with smtbmc, so the two copies are not the same design.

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
read_slang -DSYNTHESIS --empty-blackboxes ipk_pkg.sv ipk_ram_1p_box.sv ipk_keys_sweep.sv ipk_keys_gold.sv ipk_keys_gate.sv ipk_keys_stale_miter.sv --top ipk_keys_stale_miter
prep -top ipk_keys_stale_miter
cutpoint -blackbox

[files]
ipk_pkg.sv
ipk_ram_1p_box.sv
ipk_keys_sweep.sv
ipk_keys_gold.sv
ipk_keys_gate.sv
ipk_keys_stale_miter.sv
