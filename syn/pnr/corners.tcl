# Final report of each corner: worst setup and hold slack and TNS, and the nets left unrouted

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Slacks come in seconds.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts $report [format "corner %s %s worst_slack_ps %.2f tns_ps %.2f" $corner $check $worst $total]
  }
}

# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
  }
}
puts $report "nets $signal_nets unrouted $unrouted wiring_faults [check_wiring]"
close $report
