# one clock at 480 MHz, ASAP7 units are picoseconds
set clock_period 2083
set input_max 600
set input_min 50
set output_max 600
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# the reset is synchronized inside and is not buffered before placement, so only data pins are timed
set_false_path -from [get_ports rst_ni]
