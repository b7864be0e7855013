# columns of macros at the left and right core edges, pins facing the core

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr { double([$core xMin]) / $dbu }]
set core_right [expr { double([$core xMax]) / $dbu }]
set core_bottom [expr { double([$core yMin]) / $dbu }]
set core_top [expr { double([$core yMax]) / $dbu }]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# The RAM pins lie on M4 along the left edge of each macro. Origins are snapped to 0.144 um in x
# (the M3 and M5 pitches) and 0.048 um in y (the M4 pitch), so every pin sits on a track.
proc snap_up { value step } {
  return [expr { ceil($value / $step - 1e-6) * $step }]
}

proc snap_down { value step } {
  return [expr { floor($value / $step + 1e-6) * $step }]
}

# macros by master, tallest first
set groups [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    dict lappend groups [$master getName] $inst
  }
}
set masters [lsort -command { apply { { first second } {
  upvar 1 block block
  set heights {}
  foreach name [list $first $second] {
    lappend heights [[[ord::get_db] findMaster $name] getHeight]
  }
  expr { [lindex $heights 1] - [lindex $heights 0] }
} } } [dict keys $groups]]

# Columns go to the left and right edges in turn. A left column is mirrored (MY) so that its
# pins face the core, and the next column on each side starts one halo further in.
set left_edge $core_left
set right_edge $core_right
set side left
foreach name $masters {
  set master [[ord::get_db] findMaster $name]
  set width [expr { double([$master getWidth]) / $dbu }]
  set height [expr { double([$master getHeight]) / $dbu }]
  set per_column [expr { int(floor(($core_top - $core_bottom + $halo_y) / ($height + $halo_y))) }]
  if { $per_column < 1 } {
    error "macro $name ($height um) is taller than the core"
  }
  set insts [lsort -command { apply { { first second } {
    string compare [$first getName] [$second getName]
  } } } [dict get $groups $name]]

  while { [llength $insts] > 0 } {
    set column [lrange $insts 0 [expr { $per_column - 1 }]]
    set insts [lrange $insts $per_column end]
    if { $side eq "left" } {
      set x [snap_up $left_edge 0.144]
      set left_edge [expr { $x + $width + $halo_x }]
      set orientation MY
      set side right
    } else {
      set x [snap_down [expr { $right_edge - $width }] 0.144]
      set right_edge [expr { $x - $halo_x }]
      set orientation R0
      set side left
    }
    if { ($left_edge - $core_left) + ($core_right - $right_edge) > 0.5 * ($core_right - $core_left) } {
      error "macro columns take more than half of the core width"
    }

    # A register-file column that is shorter than the core shares its spare height out between
    # its macros. Every wire to the columns behind it crosses the column, and over a macro only M6
    # runs across, so the crossing wires crowd the pin edge unless the gaps are wide.
    set count [llength $column]
    set gap $halo_y
    if { [string match "fakeregfile*" $name] } {
      set even [expr { ($core_top - $core_bottom - $count * $height) / ($count + 1) }]
      set gap [expr { max($halo_y, floor($even / 0.048) * 0.048) }]
    }
    set stack [expr { $count * $height + ($count - 1) * $gap }]
    set y [snap_up [expr { $core_bottom + 0.5 * ($core_top - $core_bottom - $stack) }] 0.048]
    foreach inst $column {
      if { $y + $height > $core_top } {
        error "macro column of $name does not fit the core height"
      }
      place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation -exact
      set y [snap_up [expr { $y + $height + $gap }] 0.048]
    }
  }
}
