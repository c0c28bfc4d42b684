# Slack per corner and routing state, read by scripts/pnr_report.py

set stream [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner [sta::scenes] {
  foreach {check min_max} {setup max hold min} {
    set worst [sta::time_sta_ui [sta::worst_slack_scene $corner $min_max]]
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $corner $min_max]]
    puts $stream [format "slack %s %s worst %.3f total %.3f" $corner $check $worst $total]
  }
}

# Signal nets with two or more pins and no routed wire
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $stream "unrouted $unrouted of $signal_nets"
puts $stream "routed [design_is_routed]"
close $stream
