source $::env(LATENCY_TCL)
record_port_latency route

# Hold and limits are repaired once more on extracted wires, because hold at the fast corner still
# moved after the last repair on global routes. The router's report is written again with them.
set gains {}
if { [info exists ::env(PNR_ROUTED_ALL_GAINS)] } {
  set gains -all_gains
}
repair_routed_timing -hold_margin 5 {*}$gains \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args [list -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt]
