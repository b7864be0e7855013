# sourced by syn/pnr/signoff.tcl with its report open
puts $report "wiring_faults [check_wiring -verbose]"
