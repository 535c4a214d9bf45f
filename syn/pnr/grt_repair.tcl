source $::env(LATENCY_TCL)
record_port_latency grt

# Slew and load are repaired again on the global routes with a margin, because hold buffers added
# after the last repair can drive long wires.
estimate_parasitics -global_routing
repair_design -slew_margin 20 -cap_margin 20 -verbose

# The resizing above can speed up a shared hold buffer, so hold is repaired once more.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent 50 -verbose
global_route -start_incremental
detailed_placement
global_route -end_incremental
check_placement -verbose
write_guides $::env(RESULTS_DIR)/route.guide
