# Sign-off figures of the routed unit, run after the flow's final report

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set handle [open $report_file w]

# Cells, macros and area; fill, taps and other physical cells are not counted
set block [ord::get_db_block]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ni {CORE_WELLTAP CORE_SPACER ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
puts $handle "cells $cells"
puts $handle "macros $macros"
puts $handle [format "core_area_um2 %.1f" $core_area]
puts $handle [format "utilization_pct %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# Unrouted signal nets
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

# The worst paths at each corner
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 20 -endpoint_path_count 1 \
    -fields {fanout} > $::env(REPORTS_DIR)/6_paths_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 20 -endpoint_path_count 1 \
    > $::env(REPORTS_DIR)/6_paths_hold_$corner.rpt
}
