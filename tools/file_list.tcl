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

# sources and read_rtl options of a file list, into the globals sources and options
proc read_file_list {file_list} {
  global includes defines sources options
  set includes {}
  set defines {SYNTHESIS}
  set sources {}
  read_list $file_list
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
}
