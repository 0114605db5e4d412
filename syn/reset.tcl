# Recovery and removal of the reset release on an estimated reset tree.
# RESET_STAGE core cuts a core netlist down to its reset tree. RESET_STAGE top
# fills the core boxes of ipk_top with that tree, places every reset sink, builds
# the net as a clock tree would be built, and times the release at the slow and
# fast corners.

set corners {slow fast}
set stage $::env(RESET_STAGE)

# Views
foreach lef $::env(RESET_LEFS) {
  read_lef $lef
}
if {$stage eq "top"} {
  define_corners {*}$corners
  foreach corner $corners {
    foreach lib $::env(RESET_LIBS_[string toupper $corner]) {
      read_liberty -corner $corner $lib
    }
  }
} else {
  foreach lib $::env(RESET_LIBS_SLOW) {
    read_liberty $lib
  }
}
foreach netlist $::env(RESET_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(RESET_DESIGN)

set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]

proc master_area {inst} {
  set master [$inst getMaster]
  return [expr {double([$master getWidth]) * [$master getHeight] / $::micron / $::micron}]
}

proc output_nets {inst} {
  set nets {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getIoType] eq "OUTPUT" && [$iterm getNet] ne "NULL"} {
      lappend nets [$iterm getNet]
    }
  }
  return $nets
}

# Cells of a tree from one net, through the cells whose masters match pass_pattern
proc tree_cells {root pass_pattern} {
  set seen [dict create]
  set nets [list $root]
  while {[llength $nets] > 0} {
    set next {}
    foreach net $nets {
      foreach iterm [$net getITerms] {
        if {[$iterm getIoType] ne "INPUT"} {
          continue
        }
        set inst [$iterm getInst]
        if {[dict exists $seen [$inst getName]]} {
          continue
        }
        dict set seen [$inst getName] $inst
        if {[regexp $pass_pattern [[$inst getMaster] getName]]} {
          lappend next {*}[output_nets $inst]
        }
      }
    }
    set nets $next
  }
  return $seen
}

# Cut the design down to the reset tree and the clock network that reaches its flops,
# and return the clear and set pins that the tree does not reach and no tie cell drives
proc keep_reset_tree {reset_net clock_net} {
  set keep [tree_cells $reset_net {^sg13g2_(buf|inv)_}]
  set clock_cells {^sg13g2_(buf|inv|lgcp)_}
  dict for {name inst} [tree_cells $clock_net $clock_cells] {
    if {[regexp $clock_cells [[$inst getMaster] getName]]} {
      dict set keep $name $inst
    }
  }
  set driver [$reset_net getFirstOutput]
  if {$driver ne "NULL"} {
    dict set keep [[$driver getInst] getName] [$driver getInst]
  }
  set off_tree 0
  foreach inst [$::block getInsts] {
    if {[dict exists $keep [$inst getName]] || [string match u_reset_sync/* [$inst getName]]} {
      continue
    }
    foreach iterm [$inst getITerms] {
      if {[regexp {^(RESET_B|SET_B)$} [[$iterm getMTerm] getName]] && [$iterm getNet] ne "NULL"} {
        set source [[$iterm getNet] getFirstOutput]
        if {$source eq "NULL" || ![regexp {^sg13g2_tie} [[[$source getInst] getMaster] getName]]} {
          incr off_tree
        }
      }
    }
  }
  foreach inst [$::block getInsts] {
    if {![dict exists $keep [$inst getName]]} {
      odb::dbInst_destroy $inst
    }
  }
  return $off_tree
}

proc block_area {} {
  set area 0.0
  foreach inst [$::block getInsts] {
    set area [expr {$area + [master_area $inst]}]
  }
  return $area
}

# Core stage
if {$stage eq "core"} {
  set area [block_area]
  set off_tree [keep_reset_tree [$block findNet rst_ni] [$block findNet clk_i]]
  set channel [open $::env(RESET_CORE_AREA) w]
  puts $channel [format "%.1f %.1f %d" $area [block_area] $off_tree]
  close $channel
  write_verilog $::env(RESET_CORE_TREE)
  puts [format "core area %.1f um2, reset tree %d cells" $area [llength [$block getInsts]]]
  exit
}

# Top stage. The die holds the area of the whole top level and of every core, as
# synthesized, at the flow's utilization of 45%.
read_sdc $::env(RESET_SDC)

# The synchronizer's flop whose output leaves it
set sync_flop ""
foreach inst [$block getInsts] {
  set output [$inst findITerm Q]
  if {![string match u_reset_sync/* [$inst getName]] || $output eq "NULL" || [$output getNet] eq "NULL"} {
    continue
  }
  foreach load [[$output getNet] getITerms] {
    if {![string match u_reset_sync/* [[$load getInst] getName]]} {
      set sync_flop $inst
    }
  }
}
if {$sync_flop eq ""} {
  puts "no output flop found in u_reset_sync"
  exit 1
}
set reset_net [[$sync_flop findITerm Q] getNet]
lassign [split [string trim [read [open $::env(RESET_CORE_AREA)]]]] core_area core_tree_area core_off_tree
set cores $::env(RESET_CORES)
set full_area [expr {[block_area] + $cores * ($core_area - $core_tree_area)}]
set off_tree [expr {[keep_reset_tree $reset_net [$block findNet clk_i]] + $cores * $core_off_tree}]
remove_buffers
set sync_cell [get_cells [$sync_flop getName]]

set side [expr {int(ceil(sqrt($full_area / 0.45)))}]
set margin 20
initialize_floorplan -site CoreSite -core_area "$margin $margin [expr {$side + $margin}] [expr {$side + $margin}]" \
  -die_area "0 0 [expr {$side + 2 * $margin}] [expr {$side + 2 * $margin}]"
make_tracks

# The cells are spread evenly over the die in the order of their names, along a
# Z-order curve, so that the sinks of one unit share a compact square as its logic
# would. The global placer diverged on this netlist of two nets at 6% density.
set insts {}
foreach inst [$block getInsts] {
  lappend insts [list [$inst getName] $inst]
}
set insts [lsort -index 0 $insts]
set count [llength $insts]
set order 1
while {$order * $order < $count} {
  set order [expr {$order * 2}]
}
set pitch [expr {double($side) / $order}]
set position 0
foreach entry $insts {
  set inst [lindex $entry 1]
  set index [expr {wide($position) * $order * $order / $count}]
  set x 0
  set y 0
  for {set bit 0} {(1 << $bit) < $order} {incr bit} {
    set x [expr {$x | ((($index >> (2 * $bit)) & 1) << $bit)}]
    set y [expr {$y | ((($index >> (2 * $bit + 1)) & 1) << $bit)}]
  }
  $inst setLocation [expr {int(($margin + $x * $pitch) * $micron)}] [expr {int(($margin + $y * $pitch) * $micron)}]
  $inst setPlacementStatus PLACED
  incr position
}
place_pins -hor_layers Metal3 -ver_layers Metal2

source $::env(RESET_RC)

# Reset tree
# We build the tree by hand, because the flow's clock-tree step takes only clock pins
# as sinks. The clear and set pins are binned on a grid whose squares hold about eight
# of them, each bin gets an sg13g2_buf_8 at its centre, and the buffers are binned
# again on a grid sqrt(8) times coarser until the synchronizer drives eight or fewer.
# Eight is the library's default fanout limit, so repair_design leaves the fanout alone.
set fanout 8
set buffer_master [[ord::get_db] findMaster sg13g2_buf_8]
set loads {}
foreach iterm [$reset_net getITerms] {
  if {[$iterm getIoType] eq "INPUT"} {
    lappend loads $iterm
  }
}
set tile [expr {$side * $micron * sqrt(double($fanout) / [llength $loads])}]
set level 0
while {[llength $loads] > $fanout} {
  set bins [dict create]
  foreach iterm $loads {
    lassign [[$iterm getInst] getLocation] x y
    set column [expr {int(($x - $margin * $micron) / $tile)}]
    set row [expr {int(($y - $margin * $micron) / $tile)}]
    dict lappend bins "$column $row" $iterm
  }
  set drivers {}
  dict for {bin members} $bins {
    for {set first 0} {$first < [llength $members]} {incr first $fanout} {
      set group [lrange $members $first [expr {$first + $fanout - 1}]]
      set name reset_tree_${level}_[llength $drivers]
      set net [odb::dbNet_create $block $name]
      set inst [odb::dbInst_create $block $buffer_master $name]
      [$inst findITerm X] connect $net
      set x 0
      set y 0
      foreach iterm $group {
        $iterm disconnect
        $iterm connect $net
        lassign [[$iterm getInst] getLocation] load_x load_y
        incr x $load_x
        incr y $load_y
      }
      $inst setLocation [expr {$x / [llength $group]}] [expr {$y / [llength $group]}]
      $inst setPlacementStatus PLACED
      [$inst findITerm A] connect $reset_net
      lappend drivers [$inst findITerm A]
    }
  }
  puts "reset tree level $level, [llength $drivers] buffers"
  set loads $drivers
  set tile [expr {$tile * sqrt($fanout)}]
  incr level
}

# Long wires of the upper levels are split for a transition of at most 0.5 ns, as
# clock-tree synthesis would keep it, where the library alone allows 2.5 ns.
set_max_transition 0.5 [current_design]
estimate_parasitics -placement
repair_design
estimate_parasitics -placement
set sta_recovery_removal_checks_enabled 1

# Clear and set pins on the tree. The synchronizer's own take the asynchronous rst_ni.
set reset_pins {}
foreach inst [$block getInsts] {
  if {[string match u_reset_sync/* [$inst getName]]} {
    continue
  }
  foreach iterm [$inst getITerms] {
    if {[regexp {^(RESET_B|SET_B)$} [[$iterm getMTerm] getName]]} {
      lappend reset_pins [get_pins [$inst getName]/[[$iterm getMTerm] getName]]
    }
  }
}

set buffers 0
foreach inst [$block getInsts] {
  if {[regexp {^sg13g2_(buf|inv)_} [[$inst getMaster] getName]]} {
    incr buffers
  }
}

puts "== Reset release"
puts [format "die %d um square, %d cores, %d buffers and inverters" [expr {$side + 2 * $margin}] $cores $buffers]
puts "clear pins [llength $reset_pins] off the tree $off_tree"
foreach corner $corners {
  foreach {delay check} {max recovery min removal} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -from $sync_cell -to $reset_pins \
                 -group_path_count [llength $reset_pins] -endpoint_path_count 1 -sort_by_slack]
    set worst [dict create top none cores none]
    foreach path $paths {
      set slack [get_property $path slack]
      set part [expr {[string match g_core* [get_full_name [get_property $path endpoint]]] ? "cores" : "top"}]
      if {[dict get $worst $part] eq "none" || $slack < [dict get $worst $part]} {
        dict set worst $part $slack
      }
    }
    set arrival none
    if {[llength $paths] > 0} {
      set arrival [get_property [lindex [get_property [lindex $paths 0] points] end] arrival]
    }
    set line "$check $corner timed [llength $paths]"
    foreach field {top cores} {
      set value [dict get $worst $field]
      append line " $field [expr {$value eq "none" ? "none" : [format %.3f $value]}]"
    }
    puts "$line arrival [expr {$arrival eq "none" ? "none" : [format %.3f $arrival]}]"
  }
}

puts "== Worst release paths"
report_checks -path_delay max -corner slow -from $sync_cell -to $reset_pins -fields {fanout cap slew} -digits 3
report_checks -path_delay min -corner fast -from $sync_cell -to $reset_pins -fields {fanout cap slew} -digits 3
