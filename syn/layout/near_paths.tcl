# Setup paths with less than a tenth of the period to spare, from a saved
# stage, with placement wires and ideal clocks (NEAR_ODB, NEAR_SDC, NEAR_OUT)

source $::env(SCRIPTS_DIR)/load.tcl
load_design [file tail $::env(NEAR_ODB)] [file tail $::env(NEAR_SDC)]
estimate_parasitics -placement

set margin [expr {0.1 * 2778}]
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5000 -endpoint_path_count 1 \
    -slack_max $margin -fields {fanout} -digits 1 > $::env(NEAR_OUT)_$corner.rpt
}
