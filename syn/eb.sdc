# one clock at 480 MHz, ASAP7 units are picoseconds
set clock_period 2083
set clock_uncertainty 50
set input_max 600
set input_min 50
set output_max 600
set output_min 50

# The ports are timed against a virtual clock that arrives as late as this block's own clock tree,
# because the registers on the far side of every port sit behind a tree of about the same
# latency. The layout configuration states a latency for each block at the slow corner (late) and
# at the fast corner (early), which the layout replaces by the measured medians after the tree.
create_clock -name clk -period $clock_period [get_ports clk_i]
create_clock -name clk_io -period $clock_period
set_clock_uncertainty $clock_uncertainty [get_clocks {clk clk_io}]

# Synthesis gets no latency at all, because any latency ends its own estimate of the tree, and it
# then counts the delays on the virtual clock from the registers' clock edge.
if { [info exists ::env(CLOCK_LATENCY_LATE)] } {
  set latency_late $::env(CLOCK_LATENCY_LATE)
  set latency_early $::env(CLOCK_LATENCY_EARLY)

  # Source latency, because the flow marks every clock propagated after the tree and a virtual
  # clock then loses its network latency. The two values bound the port checks. A launch at an
  # input is late for setup and early for hold, and a capture at an output the reverse, so output
  # setup at WC, output hold at BC, input hold at WC and the W ready path are pessimistic by the
  # difference of the two.
  set_clock_latency -source -late $latency_late [get_clocks clk_io]
  set_clock_latency -source -early $latency_early [get_clocks clk_io]

  # Before the tree is built the real clock takes the late value as ideal latency, which the tree
  # then replaces. An early value on it as well would count the difference as skew between every
  # pair of registers.
  set_clock_latency $latency_late [get_clocks clk]
}

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]

set_input_delay -clock clk_io -max $input_max $data_inputs
set_input_delay -clock clk_io -min $input_min $data_inputs
set_output_delay -clock clk_io -max $output_max [all_outputs]
set_output_delay -clock clk_io -min $output_min [all_outputs]

# the reset is synchronized inside and is not buffered before placement, so only data pins are timed
set_false_path -from [get_ports rst_ni]
