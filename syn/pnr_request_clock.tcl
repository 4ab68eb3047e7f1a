# Early clock for client request flops

# A client request leaves the unit within 1.875 ns of the clock edge at its
# pin, which the insertion delay of a full clock tree alone nearly uses up.
# Each request flop is therefore clocked from the output of the first
# clock buffer after the clk pin. The paths into the flop lose that much of the cycle and the paths
# out of it gain it, and the later hold repair pads the short ones.

set block [ord::get_db_block]

proc output_driver {net} {
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      return [$iterm getInst]
    }
  }
  return ""
}

proc signal_inputs {inst} {
  set inputs {}
  foreach iterm [$inst getITerms] {
    if {[$iterm isInputSignal]} {
      lappend inputs $iterm
    }
  }
  return $inputs
}

set clk_net [[$block findBTerm clk] getNet]

foreach port $::env(REQUEST_PORTS) {
  set bterm [$block findBTerm $port]
  if {$bterm eq "NULL"} {
    utl::error FLW 902 "no port $port"
  }

  # Step back from the pin through the port buffers to the flop
  set inst [output_driver [$bterm getNet]]
  while {$inst ne "" && ![[$inst getMaster] isSequential]} {
    set inputs [signal_inputs $inst]
    if {[llength $inputs] != 1} {
      utl::error FLW 903 "$port is driven by [$inst getName], which is not a buffer"
    }
    set inst [output_driver [[lindex $inputs 0] getNet]]
  }
  if {$inst eq ""} {
    utl::error FLW 904 "no flop drives $port"
  }

  # Walk up its clock path to the net of the first buffer after the clk pin
  set clock_pin [$inst findITerm CLK]
  set root_net [$clock_pin getNet]
  while {1} {
    set buffer [output_driver $root_net]
    if {$buffer eq ""} {
      utl::error FLW 905 "[$inst getName] is clocked straight from the clk pin"
    }
    set upper [[lindex [signal_inputs $buffer] 0] getNet]
    if {$upper eq $clk_net} {
      break
    }
    set root_net $upper
  }

  # Move its clock pin to that net
  $clock_pin disconnect
  $clock_pin connect $root_net
  puts "request clock: [$inst getName] drives $port and is clocked from [$root_net getName]"
}

estimate_parasitics -placement
report_clock_latency -include_internal_latency
