# argv holds pairs of words: top, netlist, reports, sdc, threads and include once, lib, dont_use
# and file as often as needed, libraries in the order of the command line
set libs {}
set dont_use {}
set files {}
foreach {key value} $argv {
  switch -- $key {
    lib      { lappend libs $value }
    dont_use { lappend dont_use $value }
    file     { lappend files $value }
    default  { set option($key) $value }
  }
}

foreach lib $libs { read_liberty $lib }
set_dont_use $dont_use
set_thread_count $option(threads)
read_rtl -top $option(top) -include $option(include) $files
set_design_rules -same_polarity
read_sdc $option(sdc)
synthesize

write_netlist $option(netlist)

# report_results and report_checks time the netlist as written, before the layout's buffers
set prefix $option(reports)/$option(top)
report_cell_usage > ${prefix}_cells.txt
report_results > ${prefix}_results.txt
report_estimate -path_count 4 > ${prefix}_estimate.txt
report_checks -path_count 1000000 -slack_max 0 -format end > ${prefix}_negative.txt
report_checks -group_path_count 20 > ${prefix}_paths.txt
