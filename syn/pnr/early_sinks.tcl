proc delay_early_sinks { aim cell rounds } {
  set sinks [get_pins -of_objects [all_registers] -filter "is_clock==1"]
  set inserted 0
  for { set round 1 } { $round <= $rounds } { incr round } {

    # early pins by net, earliest corner
    set early [dict create]
    set count 0
    foreach pin $sinks {
      if { [get_property $pin arrival_min_rise] < $aim } {
        dict lappend early [get_full_name [get_nets -of_objects $pin]] $pin
        incr count
      }
    }
    puts "clock pins below $aim ps, round $round: $count"
    if { $count == 0 } {
      break
    }

    # A stage goes in front of the tree cell where that cell drives early pins alone, so the
    # slew at the pins stays that of the tree.
    set targets [dict create]
    dict for { net pins } $early {
      set loads [get_pins -of_objects [get_nets $net] -filter "direction==input"]
      set driver [get_pins -of_objects [get_nets $net] -filter "direction==output"]
      set inputs {}
      if { [llength $driver] == 1 && [llength $loads] == [llength $pins] } {
        set inputs [get_pins -of_objects [get_cells -of_objects $driver] -filter "direction==input"]
      }
      if { [llength $inputs] == 1 } {
        dict lappend targets [get_full_name [get_nets -of_objects $inputs]] $inputs
      } else {
        dict set targets $net $pins
      }
    }

    # later repairs would size or remove the stages
    dict for { net pins } $targets {
      set_dont_touch [insert_buffer -buffer_cell $cell -load_pins $pins -buffer_name clock_delay]
      incr inserted
    }
    estimate_parasitics -placement
  }
  puts "clock delay buffers: $inserted"
}
