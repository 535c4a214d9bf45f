proc latency_median { values } {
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

# median rise arrival at the register clock pins, WC then BC, and the sink count
# The latest arrival over both corners is that of WC and the earliest that of BC, because every
# cell of the tree is slower at WC.
proc tree_medians { } {
  set late_arrivals {}
  set early_arrivals {}
  foreach pin [all_registers -clock_pins] {
    lappend late_arrivals [get_property $pin arrival_max_rise]
    lappend early_arrivals [get_property $pin arrival_min_rise]
  }
  return [list [latency_median $late_arrivals] [latency_median $early_arrivals] \
    [llength $late_arrivals]]
}

# late and early source latency of the virtual clock as the timer holds them
# The constraints are written out and read back, so that the values are those that this step
# loaded with its SDC and not a copy kept by the scripts.
proc port_latency { } {
  set file $::env(OBJECTS_DIR)/port_latency.sdc
  write_sdc $file
  set handle [open $file r]
  set text [read $handle]
  close $handle
  file delete $file

  set late ""
  set early ""
  foreach line [split $text "\n"] {
    if { ![regexp {^set_clock_latency (.*)\[get_clocks \{?clk_io\}?\]} $line -> options] } {
      continue
    }
    if { [lsearch -exact $options -source] < 0 } {
      continue
    }
    set value [lindex $options end]
    if { [lsearch -exact $options -late] >= 0 } {
      set late $value
    } elseif { [lsearch -exact $options -early] >= 0 } {
      set early $value
    } else {
      set late $value
      set early $value
    }
  }
  return [list $late $early]
}

proc latency_record { line } {
  set handle [open $::env(REPORTS_DIR)/latency.rpt a]
  puts $handle $line
  close $handle
}

# one line per step after the tree, with the values its repairs and reports use
proc record_port_latency { step } {
  lassign [port_latency] late early
  if { $late eq "" || $early eq "" } {
    latency_record "used $step none"
    return
  }
  latency_record [format "used %s late %.2f early %.2f" $step $late $early]
}

# After the tree the virtual clock takes the measured medians, WC as late and BC as early.
# Source latency, because a virtual clock loses its network latency once the clocks are marked
# propagated.
proc update_port_latency { } {
  if { ![get_property [get_clocks clk] is_propagated] } {
    error "the clock is not propagated, so the tree latency cannot be measured"
  }
  lassign [tree_medians] late early sinks
  if { $sinks == 0 } {
    error "no register clock pins to measure"
  }
  set late [format %.2f $late]
  set early [format %.2f $early]

  file delete $::env(REPORTS_DIR)/latency.rpt
  latency_record "measured WC $late sinks $sinks"
  latency_record "measured BC $early sinks $sinks"

  set_clock_latency -source -late $late [get_clocks clk_io]
  set_clock_latency -source -early $early [get_clocks clk_io]
  record_port_latency cts
  puts "virtual clock latency after the tree: $late ps late (WC), $early ps early (BC)"
}
