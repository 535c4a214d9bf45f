# Every macro has its pins on its west edge, so each one is given 12 um of free space there for
# the wires to them.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set gap 12.0
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set core_left [expr {double([$core xMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]

proc macro_inst { name } {
  set inst [[ord::get_db_block] findInst $name]
  if { $inst eq "NULL" } {
    error "store buffer macro $name not found"
  }
  return $inst
}

proc macro_width { inst } {
  return [expr {double([[$inst getMaster] getWidth]) / [[ord::get_db_block] getDbUnitsPerMicron]}]
}

proc macro_height { inst } {
  return [expr {double([[$inst getMaster] getHeight]) / [[ord::get_db_block] getDbUnitsPerMicron]}]
}

proc put_macro { inst x y } {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  $inst setPlacementStatus FIRM
}

# tag columns
set tag_names {}
foreach way {0 1 2 3} {
  foreach row {0 1} {
    lappend tag_names "g_way\[$way\].u_RAM_ram.g_macros.g_rows\[$row\].g_cols\[0\].g_m.u_macro"
  }
}
set sample [macro_inst "u_tags.[string map {RAM lk} [lindex $tag_names 0]]"]
set tag_width [macro_width $sample]
set tag_height [macro_height $sample]
set tag_pitch [expr {$tag_height + 2 * $halo_y}]
set column_height [expr {[llength $tag_names] * $tag_pitch - 2 * $halo_y}]
if { $column_height > $core_top - $core_bottom - 2 * $halo_y } {
  error "the tag columns ($column_height um) are taller than the core"
}
set fwd_x [expr {$core_right - $halo_x - $tag_width}]
set lk_x [expr {$fwd_x - $gap - $tag_width}]
set column_bottom [expr {$core_bottom + ($core_top - $core_bottom - $column_height) / 2.0}]

foreach {ram x} [list lk $lk_x fwd $fwd_x] {
  set y $column_bottom
  foreach name $tag_names {
    set inst [macro_inst "u_tags.[string map [list RAM $ram] $name]"]
    put_macro $inst $x $y
    set y [expr {$y + $tag_pitch}]
  }
}

# bank rows
set row_limit [expr {$lk_x - $gap}]
foreach {banks edge} {{0 1} bottom {2 3} top} {
  set x [expr {$core_left + $gap}]
  foreach bank $banks {
    foreach col {0 1 2 3 4} {
      set inst [macro_inst "g_bank\[$bank\].u_bank.u_ram.g_macros.g_rows\[0\].g_cols\[$col\].g_m.u_macro"]
      set width [macro_width $inst]
      if { $edge eq "bottom" } {
        set y [expr {$core_bottom + $halo_y}]
      } else {
        set y [expr {$core_top - $halo_y - [macro_height $inst]}]
      }
      if { $x + $width + $halo_x > $row_limit } {
        error "the bank row along the $edge edge does not fit west of the tag columns"
      }
      put_macro $inst $x $y
      set x [expr {$x + $width + $gap}]
    }
  }
}
