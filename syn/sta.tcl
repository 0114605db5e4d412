# Pre-placement timing of one synthesized netlist at the slow corner.
# The netlist leaves synthesis with ABC's buffers but no real buffer trees, so a
# register-file address drives thousands of pins. We do what the flow's
# timing-driven global placement does first: remove ABC's buffers and buffer by
# gain (repair_design -pre_placement), with wires of no length. Plain
# repair_design left nets of over a thousand pins unbuffered and gave slews of
# tens of nanoseconds.
foreach lef $::env(STA_LEFS) {
  read_lef $lef
}
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(STA_NETLIST) {
  read_verilog $netlist
}
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Recovery and removal are left out, because the reset net has no wires yet.
# make reset-timing checks them on an estimated reset tree. Paths from the reset
# through logic to data pins and ports are timed here.
set sta_recovery_removal_checks_enabled 0
source $::env(STA_RC)
remove_buffers
repair_design -pre_placement

puts "== Setup summary"
report_wns -digits 3
report_tns -digits 3
report_worst_slack -max -digits 3
set paths [find_timing_paths -path_delay max -group_path_count 20000 -slack_max 0.0]
puts "failing endpoints [llength $paths]"

# Worst endpoint slack below 4 ns in each module instance, two levels down, with
# the instances of one generate loop taken together
puts "== Worst slack per instance"
set worst [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 200000 -endpoint_path_count 1 \
                -slack_max 4.0] {
  set names [lrange [split [get_full_name [get_property $path endpoint]] /] 0 end-2]
  regsub -all {\[[0-9]+\]} [join [lrange $names 0 1] /] {[*]} instance
  if {$instance eq ""} {
    set instance "(top)"
  }
  set slack [get_property $path slack]
  if {![dict exists $worst $instance] || $slack < [dict get $worst $instance]} {
    dict set worst $instance $slack
  }
}
foreach instance [lsort [dict keys $worst]] {
  puts [format "instance %-40s %8.3f" $instance [dict get $worst $instance]]
}

puts "== Worst paths"
report_checks -path_delay max -group_path_count $::env(STA_PATHS) -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3

puts "== Hold summary"
report_worst_slack -min -digits 3
