# each bank's four macros side by side, banks 0 and 1 along the bottom edge and banks 2 and 3
# along the top, with 12 um between macros for the wires of their west pins
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set gap 12.0
set row_width 0.0
foreach bank {0 1} {
  foreach col {0 1 2 3} {
    set inst [$block findInst "g_bank\[$bank\].u_bank.u_ram.g_macros.g_rows\[0\].g_cols\[$col\].g_m.u_macro"]
    set row_width [expr {$row_width + double([[$inst getMaster] getWidth]) / $dbu + $gap}]
  }
}
set core_width [expr {double([$core xMax] - [$core xMin]) / $dbu}]
set left [expr {double([$core xMin]) / $dbu + ($core_width - $row_width + $gap) / 2.0}]
set bottom [expr {double([$core yMin]) / $dbu + 2.0}]
set top [expr {double([$core yMax]) / $dbu - 2.0}]

foreach {banks edge} {{0 1} bottom {2 3} top} {
  set x $left
  foreach bank $banks {
    foreach col {0 1 2 3} {
      set name "g_bank\[$bank\].u_bank.u_ram.g_macros.g_rows\[0\].g_cols\[$col\].g_m.u_macro"
      set inst [$block findInst $name]
      set master [$inst getMaster]
      if { $edge eq "bottom" } {
        set y $bottom
      } else {
        set y [expr {$top - double([$master getHeight]) / $dbu}]
      }
      place_macro -macro_name $name -location [list $x $y] -orientation R0
      $inst setPlacementStatus FIRM
      set x [expr {$x + double([$master getWidth]) / $dbu + $gap}]
    }
  }
}
