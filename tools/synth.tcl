# gatesyn script for make synth; settings come from the environment (tools/synth.mk)

proc need {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 2
  }
  return $::env($name)
}

# Source files of a file list, with nested -f and -F lists
proc list_sources {list_file} {
  set sources {}
  set handle [open $list_file r]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -- $word {
      -f {
        incr i
        lappend sources {*}[list_sources [lindex $words $i]]
      }
      -F {
        incr i
        set nested [file join [file dirname $list_file] [lindex $words $i]]
        lappend sources {*}[list_sources $nested]
      }
      default {
        if {[string match -* $word] || [string match +* $word]} {
          puts stderr "synth.tcl: option $word in $list_file is not handled"
          exit 2
        }
        lappend sources $word
      }
    }
  }
  return $sources
}

set top [need SYNTH_TOP]
set out_dir [need SYNTH_OUT]
set sdc_file [need SYNTH_SDC]
set threads [need SYNTH_THREADS]
set effort [need SYNTH_EFFORT]
file mkdir $out_dir

# Libraries, standard cells first for the units
read_liberty -dont_use [need SYNTH_DONT_USE] {*}[need SYNTH_LIBS]
read_liberty {*}[need SYNTH_MACRO_LIBS]

# Design
set sources {}
foreach list_file [need SYNTH_LISTS] {
  lappend sources {*}[list_sources $list_file]
}
set read_options {}
foreach define [need SYNTH_DEFINES] {
  lappend read_options -define $define
}
set_reset_inputs i_rst_n
read_rtl -top $top {*}$read_options {*}$sources

# Registers keep the source's polarity, and macros whose outputs nothing reads
# stay, so that eqcheck finds a partner for every register and macro of the RTL
set_design_rules -same_polarity -keep_macros
set_thread_count $threads
read_sdc $sdc_file

# make synth runs at high effort unless told otherwise, because the medium
# (default) effort builds some wide sums as ripple chains that its own
# layout estimate then finds late
synthesize -effort $effort -stages [need SYNTH_STAGES]

# Reports
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 30 -format end > $out_dir/endpoints.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_count 100000 -format end \
  > $out_dir/inout.txt
report_checks -from [all_inputs -no_clocks] -to [all_outputs] > $out_dir/inout_path.txt
report_cell_usage > $out_dir/cells.txt
report_design_area > $out_dir/area.txt

set handle [open $out_dir/slack.txt w]
puts $handle "worst_slack_ideal_ps [worst_slack -max]"
puts $handle "total_negative_slack_ps [total_negative_slack -max]"
close $handle

write_netlist $out_dir/$top.v
