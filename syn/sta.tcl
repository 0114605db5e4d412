# Pre-placement timing of one synthesized netlist at the slow corner.
# The netlist leaves synthesis with no buffer trees, so a register-file address
# drives thousands of pins and its slew swamps every path. Under OpenROAD we let
# repair_design buffer and size for fanout, slew and capacitance (wires have no
# length yet) before timing. Under OpenSTA alone the nets stay unbuffered.
# Recovery and removal are left out until the reset net is built.
if {[info commands read_lef] ne ""} {
  foreach lef $::env(STA_LEFS) {
    read_lef $lef
  }
}
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)
set sta_recovery_removal_checks_enabled 0
if {[info commands repair_design] ne ""} {
  source $::env(STA_RC)
  repair_design
} else {
  # The reset synchronizer's output reaches every flop of the top level unbuffered,
  # so its paths are left out here. Layout times them on the built reset tree.
  set reset_sync [get_cells -quiet u_reset_sync/*]
  if {[llength $reset_sync] > 0} {
    set_false_path -from $reset_sync
  }
}

puts "== Setup summary"
report_wns -digits 3
report_tns -digits 3
report_worst_slack -max -digits 3
set paths [find_timing_paths -path_delay max -group_path_count 20000 -slack_max 0.0]
puts "failing endpoints [llength $paths]"

puts "== Worst paths"
report_checks -path_delay max -group_path_count $::env(STA_PATHS) -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3

puts "== Hold summary"
report_worst_slack -min -digits 3
