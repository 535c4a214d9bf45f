# worst paths of each corner, routed nets and power grid, for the report check
set report_file $::env(REPORTS_DIR)/6_checks.rpt
set handle [open $report_file w]
close $handle

# Each corner is reported with its own stated latency on the virtual clock, in place of the
# early and late pair that bounds both corners during repair.
set stated [dict create WC $::env(CLOCK_LATENCY_LATE) BC $::env(CLOCK_LATENCY_EARLY)]
foreach corner $::env(CORNERS) {
  set_clock_latency -source [dict get $stated $corner] [get_clocks clk_io]
  foreach {check delay} {setup max hold min} {
    set handle [open $report_file a]
    puts $handle "corner $corner $check"
    close $handle
    report_checks -corner $corner -path_delay $delay -group_path_count 1 \
      -format full_clock_expanded -fields {slew cap fanout} -digits 1 >> $report_file
  }
}
set_clock_latency -source -late $::env(CLOCK_LATENCY_LATE) [get_clocks clk_io]
set_clock_latency -source -early $::env(CLOCK_LATENCY_EARLY) [get_clocks clk_io]

# median tree latency at the register clock pins
# The latest arrival at a clock pin over both corners is that of WC and the earliest that of BC.
proc median { values } {
  set sorted [lsort -real $values]
  set count [llength $sorted]
  if { $count == 0 } {
    return 0
  }
  set middle [expr { $count / 2 }]
  if { $count % 2 } {
    return [lindex $sorted $middle]
  }
  return [expr { ([lindex $sorted [expr { $middle - 1 }]] + [lindex $sorted $middle]) / 2.0 }]
}

set late_arrivals {}
set early_arrivals {}
foreach pin [all_registers -clock_pins] {
  lappend late_arrivals [get_property $pin arrival_max_rise]
  lappend early_arrivals [get_property $pin arrival_min_rise]
}
set handle [open $report_file a]
foreach {corner arrivals} [list WC $late_arrivals BC $early_arrivals] {
  puts $handle [format "latency %s stated %.1f median %.1f sinks %d" $corner \
    [dict get $stated $corner] [median $arrivals] [llength $arrivals]]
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
