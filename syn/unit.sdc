# Atwater-PTP unit constraints for layout, 80 MHz

# Keep the name clk_period, because the flow reads the ABC target from this line
set clk_period 12.5
set unit $::env(DESIGN_NAME)

create_clock -name clk -period $clk_period [get_ports clk]

# Leave 0.1 ns for clock jitter and 0.2 ns of margin on every setup check
set_clock_uncertainty -setup 0.3 [get_clocks clk]

# Port budgets as fractions of the period. In every class the driver's
# share, the receiver's share and a tenth for the wire make up one period.
set data_input_max [expr {0.40 * $clk_period}]
set data_output_max [expr {0.70 * $clk_period}]
set request_input_max [expr {0.25 * $clk_period}]
set request_output_max [expr {0.85 * $clk_period}]
set grant_input_max [expr {0.75 * $clk_period}]
set grant_output_max [expr {0.35 * $clk_period}]
# Hold contract between units. An output changes no earlier than 0.6 ns after
# the clock edge at the unit's pin and an input may change 0.4 ns after it,
# which leaves 0.2 ns for clock skew between two units laid out apart.
set input_min 0.4
set output_min -0.6

# Ports of the same-cycle handshakes. A server turns a request into its
# grant within the cycle, and a client drives the request from a flop.
set server_requests {
  atw_arith {mul_req_valid* div_req_valid*}
}
set server_grants {
  atw_arith {mul_req_ready* div_req_ready*}
}
set client_requests {
  atw_port {mul_req_valid}
  atw_pdelay {mul_req_valid div_req_valid}
  atw_sync {mul_req_valid}
  atw_servo {mul_req_valid}
  atw_io {div_req_valid}
}
set client_grants {
  atw_port {mul_req_ready}
  atw_pdelay {mul_req_ready div_req_ready}
  atw_sync {mul_req_ready}
  atw_servo {mul_req_ready}
  atw_io {div_req_ready}
}

proc unit_ports {table unit} {
  if {[dict exists $table $unit]} {
    return [get_ports [dict get $table $unit]]
  }
  return {}
}

# Model a neighbouring unit as driver and load
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $inputs
set_load 0.02 $outputs

# Apply the data budget to every port, then the handshake budgets
set_input_delay -max $data_input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $data_output_max -clock clk $outputs
set_output_delay -min $output_min -clock clk $outputs

foreach port [unit_ports $server_requests $unit] {
  set_input_delay -max $request_input_max -clock clk $port
}
foreach port [unit_ports $client_grants $unit] {
  set_input_delay -max $grant_input_max -clock clk $port
}
foreach port [unit_ports $server_grants $unit] {
  set_output_delay -max $grant_output_max -clock clk $port
}
foreach port [unit_ports $client_requests $unit] {
  set_output_delay -max $request_output_max -clock clk $port
}

# Skip the reset net until placement, because it is one unbuffered net with
# thousands of loads until then and would steer the floorplan timing repair.
# syn/pnr_post_floorplan.tcl removes this exception before the floorplan SDC
# is written, so every later step times rst_n as a data input.
set_false_path -from [get_ports rst_n]

# Bound the asynchronous inputs from the pin to the first flop of
# atw_cdc_sync, because the interface specification states the lag of the
# 1PPS and event timestamps from the pin. The bound counts the data path only,
# without clock latency, and these pins have no hold check.
set async_max_delay 1.0
set async_inputs [get_ports -quiet {pps_in event_in*}]
if {[llength $async_inputs] > 0} {
  set_input_delay 0 -clock clk $async_inputs
  set_max_delay $async_max_delay -ignore_clock_latency -from $async_inputs
  set_false_path -hold -from $async_inputs
}
