# Cells that drive an output port of a unit or level stay where the level above leaves the output
# unread. Otherwise the removal of dead logic takes them out, the port is left without a driver,
# and the unit no longer matches its RTL at its own ports.
set block [ord::get_db_block]
set handle [open $::env(RESULTS_DIR)/port_drivers.txt]
set names [split [string trim [read $handle]] "\n"]
close $handle

# A driver whose signal leaves the top through a port is always read, so it is left free. Kept,
# it could neither be sized nor buffered, and the long wire to its pin broke the slew limit.
proc drives_top_port { inst } {
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if { [$iterm isOutputSignal] && $net ne "NULL" && $net ne "" && [llength [$net getBTerms]] > 0 } {
      return 1
    }
  }
  return 0
}

set missing {}
set free 0
foreach name $names {
  set inst [$block findInst $name]
  if { $inst eq "NULL" || $inst eq "" } {
    lappend missing $name
    continue
  }
  if { [drives_top_port $inst] } {
    incr free
    continue
  }
  $inst setDoNotTouch 1
}
puts "port drivers kept: [expr { [llength $names] - [llength $missing] - $free }] of [llength $names],\
  $free at top ports left free"
if { [llength $missing] > 0 } {
  error "port drivers not in the design: [lrange $missing 0 4]"
}
