# worst slack of each corner and the routing state, one line each
set report [open $::env(REPORTS_DIR)/6_pnr_check.txt w]

foreach corner [sta::scenes] {
  set scene [sta::find_scene $corner]
  puts $report "setup $corner [sta::format_time [sta::worst_slack_scene $scene max] 1]"
  puts $report "hold $corner [sta::format_time [sta::worst_slack_scene $scene min] 1]"
}
puts $report "routed [design_is_routed]"

close $report
