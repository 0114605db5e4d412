# SRAM macros in one row along the bottom of the core, pins up towards the logic. The
# bottom edge carries no ports (PLACE_PINS_ARGS), because global routing finds no track
# across a macro.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set gap 20.0

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]

set width 0.0
foreach inst $macros {
  set width [expr {$width + double([[$inst getMaster] getWidth]) / $dbu + $gap}]
}
set x [expr {([$core xMin] + [$core xMax]) / (2.0 * $dbu) - ($width - $gap) / 2.0}]
set y [expr {[$core yMin] / double($dbu) + 3.78}]

foreach inst $macros {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation MX
  set x [expr {$x + double([[$inst getMaster] getWidth]) / $dbu + $gap}]
}
