# synthesis at the slow corner with its reports
# words: top file_list sdc out_prefix threads lib..

lassign $argv top file_list sdc out threads
set libs [lrange $argv 5 end]

# file list: sources, +incdir+, +define+ and nested -f, paths from the current folder
proc read_list {path} {
  global includes defines sources
  set handle [open $path]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    set line [lindex [split $line "#"] 0]
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line ne ""} {
      lappend words {*}$line
    }
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      read_list [lindex $words $i]
    } elseif {[string match "+incdir+*" $word]} {
      lappend includes {*}[lrange [split $word "+"] 2 end]
    } elseif {[string match "+define+*" $word]} {
      lappend defines {*}[lrange [split $word "+"] 2 end]
    } else {
      lappend sources $word
    }
  }
}

set includes {}
set defines {SYNTHESIS}
set sources {}
read_list $file_list

set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}

set options {}
foreach dir [lsort -unique $includes] {
  lappend options -include $dir
}
foreach name [lsort -unique $defines] {
  if {[string first "=" $name] < 0} {
    set name "$name=1"
  }
  lappend options -define $name
}
set_design_rules -same_polarity
read_rtl -top $top {*}$options {*}$sources
link_design $top
read_sdc $sdc
# gatesyn spends all spare time on area, so it is told to leave 150 ps of the 2083 ps period for layout
set_layout_estimate -figures {aim 0.928}
synthesize

report_results
report_estimate -path_count 4
report_cell_usage
report_memories
write_netlist $out.v
