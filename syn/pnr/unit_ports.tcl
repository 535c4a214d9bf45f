# The small build keeps its units as modules, and each is proved against its own rtl. Logic that
# only a unit port reads, such as a unit output that the top leaves unread, is dead to the
# floorplan and the placement's repair, which remove it and leave the port without a driver. The
# port nets that no top output depends on are therefore kept as they are. They carry no timing.

# nets on which a top output depends, found backwards from the outputs through every cell
proc live_nets { block } {
  set live [dict create]
  set seen [dict create]
  set queue {}
  foreach bterm [$block getBTerms] {
    set net [$bterm getNet]
    if { [$bterm getIoType] ne "INPUT" && $net ne "NULL" && ![dict exists $live $net] } {
      dict set live $net 1
      lappend queue $net
    }
  }
  for { set head 0 } { $head < [llength $queue] } { incr head } {
    foreach iterm [[lindex $queue $head] getITerms] {
      if { [$iterm getIoType] ne "OUTPUT" } {
        continue
      }
      set inst [$iterm getInst]
      if { [dict exists $seen $inst] } {
        continue
      }
      dict set seen $inst 1
      foreach input [$inst getITerms] {
        set net [$input getNet]
        if { [$input getIoType] ne "OUTPUT" && $net ne "NULL" && ![dict exists $live $net] } {
          dict set live $net 1
          lappend queue $net
        }
      }
    }
  }
  return $live
}

set block [ord::get_db_block]
set live [live_nets $block]
set kept 0
foreach mod_inst [$block getModInsts] {
  foreach pin [get_pins -of_objects [get_cells [$mod_inst getHierarchicalName]]] {
    foreach net [get_nets -of_objects $pin] {
      if { ![dict exists $live [sta::sta_to_db_net $net]] } {
        set_dont_touch $net
        incr kept
      }
    }
  }
}
puts "unit port nets that no output depends on, kept: $kept of [dict size $live] live nets"
