# Pre-placement timing of one synthesized netlist at the slow corner.
# Recovery and removal are left out because the reset net is not buffered yet.
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)
set sta_recovery_removal_checks_enabled 0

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
