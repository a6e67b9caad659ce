# Sign-off figures of the routed block, run after the flow's final report

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set handle [open $report_file w]

# Unrouted signal nets
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "signal_nets $signal_nets"
puts $handle "unrouted_nets $unrouted"

# Worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    puts $handle [format "corner %s %s_worst_slack_ps %.1f" $corner $check $slack]
  }
}
close $handle

# Endpoints with less than a tenth of the period to spare at each corner
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 1000 -endpoint_path_count 1 \
    -slack_max 278 -format end > $::env(REPORTS_DIR)/6_near_setup_$corner.rpt
  report_checks -path_delay max -corner $corner -group_path_count 20 -endpoint_path_count 1 \
    -fields {fanout} > $::env(REPORTS_DIR)/6_paths_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 20 -endpoint_path_count 1 \
    > $::env(REPORTS_DIR)/6_paths_hold_$corner.rpt
}
