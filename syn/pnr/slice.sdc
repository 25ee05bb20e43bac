# 600 MHz, times in ps
set clock_period 1667
set input_max [expr {0.30 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set io_min 20
set io_latency 200

create_clock -name clk -period $clock_period [get_ports clk_i]

# I/O CLOCK
# The flops outside the block see the same clock tree depth as the flops
# inside, so the ports are timed against a virtual clock that carries an
# estimate of the block's insertion delay. Against the ideal port clock every
# input would fail hold by the whole tree. The latency is a source latency
# because a plain latency on a virtual clock is dropped once clocks are
# propagated.
create_clock -name clk_io -period $clock_period
set_clock_latency -source $io_latency [get_clocks clk_io]

# PORTS
# Inside the top level the reset input comes from the reset synchronizer's
# flop, so unlike the top it is timed as a data input and its release gets
# recovery and removal checks.
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_io -max $input_max $inputs
set_input_delay -clock clk_io -min $io_min $inputs
set_output_delay -clock clk_io -max $output_max [all_outputs]
set_output_delay -clock clk_io -min $io_min [all_outputs]
