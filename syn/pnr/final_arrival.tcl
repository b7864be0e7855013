# clock arrival of a finished layout whose sign-off report lacks it, run through the flow's run
# target with RESULTS_DIR on the layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

source [file join [file dirname [info script]] clock_arrival.tcl]
set report [open $::env(REPORTS_DIR)/6_clock_arrival.rpt w]
foreach corner $::env(CORNERS) {
  write_clock_arrival $report $corner
}
close $report
