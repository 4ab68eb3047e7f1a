# Atwater-PTP constraints, 80 MHz

# Keep the name clk_period, because the flow reads the ABC target from this line
set clk_period 12.5
set io_delay [expr {0.3 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay $io_delay -clock clk $inputs
set_output_delay $io_delay -clock clk [all_outputs]

# Leave the reset net untimed until it is buffered after placement
set_false_path -from [get_ports rst_n]

# Asynchronous inputs enter through atw_cdc_sync
set_false_path -from [get_ports {pps_in event_in[*]}]
