# Unit layout summary after extraction

set report [open $::env(REPORTS_DIR)/6_unit_summary.rpt w]

# Count the signal nets with and without wires
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed unrouted $unrouted"

# Report setup and hold at each corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e9}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e9}]
    puts $report [format "corner %s %s worst %.4f total %.4f" $corner $check $worst $total]
  }
}
close $report
