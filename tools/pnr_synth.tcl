# gatesyn tools/pnr_synth.tcl TOP NETLIST STAGES REPORTS, with the SCO_ variables that tools.mk sets

lassign $argv top netlist stages reports

foreach lib $::env(SCO_LIBS) {
  read_liberty $lib
}

# Registers that equal others, such as the sign copies of a product or sum whose range is narrower
# than its word, are kept. Merging them rests on a range that synthesis only simulates, and the
# equivalence checker then has to prove that range over the whole datapath, which it does not
# finish.
set_keep_registers
set_design_rules -same_polarity
set_dont_use $::env(SCO_DONT_USE)
set_thread_count $::env(SCO_THREADS)

# Units and the levels above them keep their modules and the ports of the text, so that the
# equivalence checker can take the netlist unit by unit. Each is built where it stands, with the
# times of the whole design.
if { [info exists ::env(SCO_KEEP_MODULES)] && $::env(SCO_KEEP_MODULES) ne "" } {
  set_keep_hierarchy -in_place {*}$::env(SCO_KEEP_MODULES)
}

foreach define $::env(SCO_DEFINES) {
  read_rtl -define $define
}
read_rtl -top $top -include rtl {*}$::env(SCO_FILES)
link_design $top
read_sdc $::env(SCO_SDC)

synthesize -stages $stages
write_netlist $netlist

# timed as written, before the layout's buffers
report_cell_usage > $reports/cells.txt
report_results > $reports/results.txt
report_checks -path_count 1000000 -slack_max 0 -format end > $reports/negative.txt
report_checks -group_path_count 20 > $reports/paths.txt
