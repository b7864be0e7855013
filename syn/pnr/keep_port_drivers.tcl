# Cells that drive an output port of a unit or level stay where the level above leaves the output
# unread. Otherwise the removal of dead logic takes them out, the port is left without a driver,
# and the unit no longer matches its RTL at its own ports.
set block [ord::get_db_block]
set handle [open $::env(RESULTS_DIR)/port_drivers.txt]
set names [split [string trim [read $handle]] "\n"]
close $handle

set missing {}
foreach name $names {
  set inst [$block findInst $name]
  if { $inst eq "NULL" || $inst eq "" } {
    lappend missing $name
    continue
  }
  $inst setDoNotTouch 1
}
puts "port drivers kept: [expr { [llength $names] - [llength $missing] }] of [llength $names]"
if { [llength $missing] > 0 } {
  error "port drivers not in the design: [lrange $missing 0 4]"
}
