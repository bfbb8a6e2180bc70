# worst slack by corner, routing state
set report [open $::env(REPORTS_DIR)/6_signoff.txt w]
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    puts $report "${corner}_$check [sta::worst_slack -$check -corner $corner]"
  }
}
puts $report "routed [design_is_routed]"
close $report
