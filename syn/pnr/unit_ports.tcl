# The floorplan removes logic that nothing reads, and in the small build that takes the drivers of
# unit outputs that the top leaves unread, and the top's drivers of unit inputs that a unit leaves
# unread. Each unit is proved against its own rtl, so these nets are kept until the removal is
# done (unit_ports_release.tcl).
proc unit_port_nets { } {
  set nets {}
  foreach mod_inst [[ord::get_db_block] getModInsts] {
    foreach pin [get_pins -of_objects [get_cells [$mod_inst getHierarchicalName]]] {
      lappend nets {*}[get_nets -of_objects $pin]
    }
  }
  return $nets
}

set_dont_touch [unit_port_nets]
