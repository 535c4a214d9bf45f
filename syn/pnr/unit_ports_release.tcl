# the unit ports' nets, kept through the floorplan's removal of dead logic (unit_ports.tcl), may be
# buffered again
unset_dont_touch [unit_port_nets]
