# macros unmirrored, origin on the M3, M4 and M5 track grid
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set step_x [expr {round(0.144 * $dbu)}]
set step_y [expr {round(0.048 * $dbu)}]

foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set status [$inst getPlacementStatus]
  set box [$inst getBBox]
  set x [expr {[$box xMin] - [$die xMin]}]
  set y [expr {[$box yMin] - [$die yMin]}]
  set x [expr {[$die xMin] + round(double($x) / $step_x) * $step_x}]
  set y [expr {[$die yMin] + round(double($y) / $step_y) * $step_y}]

  $inst setPlacementStatus PLACED
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus $status
  puts "macro [$inst getName] R0 at [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]"
}
