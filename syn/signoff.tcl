# design rules of the final layout
# The router leaves faults among cells, supplies, fill and blockages out of
# its own count, so the filled layout is checked again. The flow has removed
# the routing blockages of macro_pins.tcl by now, so only real shapes count.
set drc_file $::env(REPORTS_DIR)/6_drc.rpt
drt::check_drc -output_file $drc_file
set handle [open $drc_file]
set violations [regexp -all -line {^\s*violation type} [read $handle]]
close $handle

# worst slack by corner, routing state, final violations
set report [open $::env(REPORTS_DIR)/6_signoff.txt w]
foreach corner {WC BC} {
  foreach check {max min} {
    puts $report "${corner}_$check [sta::worst_slack -$check -corner $corner]"
  }
}
puts $report "routed [design_is_routed]"
puts $report "drc $violations"
close $report

# worst paths by corner, for the report of a miss
foreach corner {WC BC} {
  foreach check {max min} {
    report_checks -path_delay $check -corner $corner -group_path_count 5 -digits 1 \
      > $::env(REPORTS_DIR)/6_paths_${corner}_$check.txt
  }
}
