# generic gates of the whole design after bit-level optimisation, for the port path check
# words: top file_list out threads libs..

lassign $argv top file_list out threads
set libs [lrange $argv 4 end]

source tools/file_list.tcl
read_file_list $file_list

set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}

read_rtl -top $top {*}$options {*}$sources
link_design $top
# the stage opt holds one-bit gates and registers, with the macros as instances
synthesize -effort 0 -dump opt=$out -stop_after opt
