# earliest and latest arrival of the rising edge of clk at the register clock pins, flip-flops and
# macros alike, in ps after clk_i

proc clock_arrival { corner } {
  sta::redirect_string_begin
  report_clock_latency -clock clk -corner $corner -digits 2
  set text [sta::redirect_string_end]

  set rising 0
  foreach line [split $text "\n"] {
    if { [string match "rise -> rise*" [string trim $line]] } {
      set rising 1
    } elseif { [string match "fall -> fall*" [string trim $line]] } {
      set rising 0
    } elseif { $rising && [regexp {^\s*(\S+)\s+(\S+)\s+latency\s*$} $line -> earliest latest] } {
      if { [string is double -strict $earliest] && [string is double -strict $latest] } {
        return [list $earliest $latest]
      }
    }
  }
  error "no arrival range of clk at corner $corner"
}

# A failed measurement is written as unread rather than stopping the final report, so the report
# step still fails on it.
proc write_clock_arrival { channel corner } {
  if { [catch { clock_arrival $corner } range] } {
    puts "clock arrival at $corner: $range"
    set range {unread unread}
  }
  puts $channel "clock_arrival_earliest $corner [lindex $range 0]"
  puts $channel "clock_arrival_latest $corner [lindex $range 1]"
}
