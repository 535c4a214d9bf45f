# worst paths of each corner, routed nets and power grid, for the report check
set report_file $::env(REPORTS_DIR)/6_checks.rpt
set handle [open $report_file w]
close $handle

source $::env(LATENCY_TCL)
record_port_latency final

# Each corner is reported with its own measured latency on the virtual clock, in place of the
# early and late pair that bounds both corners during repair.
lassign [port_latency] late early
set used [dict create WC $late BC $early]
set stated [dict create WC $::env(CLOCK_LATENCY_LATE) BC $::env(CLOCK_LATENCY_EARLY)]
foreach corner $::env(CORNERS) {
  if { [dict get $used $corner] ne "" } {
    set_clock_latency -source [dict get $used $corner] [get_clocks clk_io]
  }
  foreach {check delay} {setup max hold min} {
    set handle [open $report_file a]
    puts $handle "corner $corner $check"
    close $handle
    report_checks -corner $corner -path_delay $delay -group_path_count 1 \
      -format full_clock_expanded -fields {slew cap fanout} -digits 1 >> $report_file
  }
}
if { $late ne "" && $early ne "" } {
  set_clock_latency -source -late $late [get_clocks clk_io]
  set_clock_latency -source -early $early [get_clocks clk_io]
}

# routed tree latency beside the values used
lassign [tree_medians] late_median early_median sinks
set handle [open $report_file a]
foreach {corner median} [list WC $late_median BC $early_median] {
  set value [dict get $used $corner]
  if { $value eq "" } {
    set value none
  }
  puts $handle [format "latency %s stated %.1f used %s median %.1f sinks %d" $corner \
    [dict get $stated $corner] $value $median $sinks]
}
close $handle

# a signal net with two or more pins needs wires
set block [ord::get_db_block]
set connected 0
set routed 0
foreach net [$block getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr connected
  if { [$net getWire] ne "NULL" } {
    incr routed
  }
}

set handle [open $report_file a]
puts $handle "nets $connected routed $routed"
close $handle

foreach net {VDD VSS} {
  set faults $::env(REPORTS_DIR)/6_grid_$net.rpt
  file delete $faults
  set status [catch { check_power_grid -net $net -error_file $faults } message]
  set handle [open $report_file a]
  if { $status == 0 } {
    puts $handle "grid $net connected"
  } else {
    puts $handle "grid $net faults: $message"
  }
  close $handle
}
