# 600 MHz, times in ps
set clock_period 1667
set input_max [expr {0.30 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk_i]

# PORTS
# Inside the top level the reset input comes from the reset synchronizer's
# flop, so unlike the top it is timed as a data input and its release gets
# recovery and removal checks.
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $io_min $inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]
