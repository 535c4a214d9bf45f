# Hold repair again with a higher buffer cap, because the flow's own repair stops at 20 % of the
# cells, which the larger blocks reached.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
report_worst_slack -max
report_worst_slack -min
