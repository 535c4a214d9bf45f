source $::env(LATENCY_TCL)

# port latency from the tree
# The flow's own repair after the tree is skipped (SKIP_CTS_REPAIR_TIMING) and run here, so that
# it already times the ports against the measured latency.
estimate_parasitics -placement
update_port_latency
repair_timing_helper
detailed_placement
check_placement -verbose

# Hold repair again with a higher buffer cap, because the flow's own repair stops at 20 % of the
# cells, which the larger blocks reached.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
report_worst_slack -max
report_worst_slack -min
