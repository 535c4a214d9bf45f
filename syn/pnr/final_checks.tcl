# worst paths of each corner, routed nets and power grid, for the report check
set report_file $::env(REPORTS_DIR)/6_checks.rpt
set handle [open $report_file w]
close $handle

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set handle [open $report_file a]
    puts $handle "corner $corner $check"
    close $handle
    report_checks -corner $corner -path_delay $delay -group_path_count 1 \
      -format full_clock_expanded -fields {slew cap fanout} -digits 1 >> $report_file
  }
}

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
