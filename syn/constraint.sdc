# Atwater-PTP constraints, 80 MHz

# Keep the name clk_period, because the flow reads the ABC target from this line
set clk_period 12.5
set io_delay [expr {0.3 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

# Leave 0.1 ns for clock jitter and 0.2 ns of margin on every setup check
set_clock_uncertainty -setup 0.3 [get_clocks clk]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay $io_delay -clock clk $inputs
set_output_delay $io_delay -clock clk [all_outputs]

# Leave the reset net untimed until it is buffered after placement
set_false_path -from [get_ports rst_n]

# Bound the asynchronous inputs from the pin to the first flop of
# atw_cdc_sync, data path only, because the interface specification states
# the lag of the 1PPS and event timestamps from the pin
set async_inputs [get_ports {pps_in event_in[*]}]
set_input_delay 0 -clock clk $async_inputs
set_max_delay 1.0 -ignore_clock_latency -from $async_inputs
set_false_path -hold -from $async_inputs
