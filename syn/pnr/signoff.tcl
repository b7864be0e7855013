# sign-off figures of the routed layout, one name and value a line, from the extracted parasitics

source [file join [file dirname [info script]] clock_arrival.tcl]

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# slack and clock arrival at each corner
foreach corner $::env(CORNERS) {
  puts $report "setup_worst_slack $corner [worst_slack -max -corner $corner]"
  puts $report "setup_tns $corner [total_negative_slack -max -corner $corner]"
  puts $report "hold_worst_slack $corner [worst_slack -min -corner $corner]"
  puts $report "hold_tns $corner [total_negative_slack -min -corner $corner]"
  write_clock_arrival $report $corner
}
puts $report "setup_violations [sta::endpoint_violation_count max]"
puts $report "hold_violations [sta::endpoint_violation_count min]"

# Pins beyond the slew and capacitance limits of the libraries at each corner. Slack at a pin
# beyond the tables is extrapolated, so each violation fails the layout.
set limits [open $::env(REPORTS_DIR)/6_signoff_limits.rpt w]
set counts {}
set sums { max_slew_violations 0 max_capacitance_violations 0 }
foreach corner $::env(CORNERS) {
  foreach { key check } { max_slew_violations -max_slew max_capacitance_violations -max_capacitance } {
    sta::redirect_string_begin
    report_check_types $check -violators -corner $corner -no_line_splits
    set text [sta::redirect_string_end]
    puts $limits "corner $corner $check\n$text"
    set count [regexp -all -line {\(VIOLATED\)\s*$} $text]
    lappend counts $key $corner $count
    dict incr sums $key $count
  }
}
close $limits

# The timer's own counts cover every corner at once. Where they exceed the sum of the corners, a
# row of the reports above was not read, and the lines are written unread.
set totals [list max_slew_violations [sta::max_slew_violation_count] \
  max_capacitance_violations [sta::max_capacitance_violation_count]]
foreach { key corner count } $counts {
  if { [dict get $totals $key] > [dict get $sums $key] } {
    set count unread
  }
  puts $report "$key $corner $count"
}

# Gaps in the constraints: unclocked register pins, ports without a delay, untimed endpoints,
# loops. A gap leaves its paths out of the slack figures above, so each warning fails the layout.
set gaps $::env(REPORTS_DIR)/6_signoff_gaps.rpt
check_setup -verbose > $gaps
set channel [open $gaps r]
set warnings [regexp -all -line {^Warning:} [read $channel]]
close $channel
puts $report "constraint_warnings $warnings"

# Nets of two or more pins with no wire, clock nets included. The tree builder marks its nets as
# CLOCK, so a check of SIGNAL nets alone skips the whole tree.
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in { POWER GROUND } } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" || [$net getWire] eq "" } {
    incr unrouted
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted"

# Design rules of the final layout, checked again because the router's count leaves out markers
# among cells, at supplies, fill and blockages. The flow has deleted the routing obstructions by
# now, so the V4 strips of pin_access.tcl, which have no mask shape, take no part.
set drc $::env(REPORTS_DIR)/6_signoff_drc.rpt
drt::check_drc -output_file $drc
set channel [open $drc r]
puts $report "drc_violations [regexp -all -line {^violation type:} [read $channel]]"
close $channel
puts $report "antenna_violations [check_antennas -report_file $::env(REPORTS_DIR)/6_signoff_antennas.rpt]"

# opens and dead ends of the wiring, from a check of the router named by the make include
if { [info exists ::env(SCO_WIRING_CHECK)] } {
  source $::env(SCO_WIRING_CHECK)
}

close $report

# clock arrival at the registers and the worst paths of each corner
set paths $::env(REPORTS_DIR)/6_signoff_paths.rpt
close [open $paths w]
foreach corner $::env(CORNERS) {
  report_clock_latency -clock clk -corner $corner >> $paths
  report_checks -path_delay max -corner $corner -group_path_count 3 -fields {fanout} >> $paths
  report_checks -path_delay min -corner $corner -group_path_count 3 -fields {fanout} >> $paths
  report_checks -path_delay min_max -corner $corner -slack_max 0 -group_path_count 1000 -format end >> $paths
}
