# 600 MHz, times in ps
set clock_period 1667
set input_max [expr {0.30 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set io_min 20
set io_latency 200

create_clock -name clk -period $clock_period [get_ports clk_i]

# I/O CLOCK
# As in the slice, the ports are timed against a virtual clock with an
# estimate of the insertion delay as its source latency, so that the inputs
# do not fail hold by the whole clock tree.
create_clock -name clk_io -period $clock_period
set_clock_latency -source $io_latency [get_clocks clk_io]

# DATA PORTS
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay -clock clk_io -max $input_max $data_inputs
set_input_delay -clock clk_io -min $io_min $data_inputs
set_output_delay -clock clk_io -max $output_max [all_outputs]
set_output_delay -clock clk_io -min $io_min [all_outputs]

# The reset input is asserted asynchronously and released through the reset
# synchronizer, so only the synchronizer output is timed.
set_false_path -from [get_ports rst_ni]
