# No step gives a kept unit new ports or moves its logic across them, so that the routed netlist
# of the small build can be proved unit by unit. The setting is stored in the design, so the later
# steps keep it.
set_opt_config -keep_module_ports 1
