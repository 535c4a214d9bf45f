# synthesis at the slow corner with its reports
# words: top file_list sdc out_prefix threads lib..

lassign $argv top file_list sdc out threads
set libs [lrange $argv 5 end]

source tools/file_list.tcl
read_file_list $file_list

set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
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
