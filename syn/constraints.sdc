# 600 MHz, times in ps
set clock_period 1667
set input_max [expr {0.30 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set input_min 20
# An output must stay stable past the edge for the receiving flop's hold time
# and the clock skew, which SDC takes as a negative minimum delay.
set output_min -40

create_clock -name clk -period $clock_period [get_ports clk_i]

# DATA PORTS
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# The reset input is asserted asynchronously and released through the reset
# synchronizer, so only the synchronizer output is timed.
set_false_path -from [get_ports rst_ni]
