# Clock insertion of a placed partition, for the chip's clock tree
source $::env(LDW_SYN_DIR)/reference.tcl

# Late (max) or early (min) rising clock arrival at a pin, in ps, per corner.
# The path tags name the corner ("4 WC ^max clk ^ (clock prop) ..."), which
# no property gives.
proc ldw_clock_arrivals { pin { min_max max } } {
  set arrivals [dict create]
  foreach vertex [$pin vertices] {
    set iterator [$vertex path_iterator rise $min_max]
    while { [$iterator has_next] } {
      set path [$iterator next]
      if { [regexp "^\\S+ (\\S+) \\^$min_max clk \\^" [$path tag] -> corner] } {
        set arrival [expr { [$path arrival] * 1e12 }]
        if { ![dict exists $arrivals $corner]
            || ($min_max eq "max" && $arrival > [dict get $arrivals $corner])
            || ($min_max eq "min" && $arrival < [dict get $arrivals $corner]) } {
          dict set arrivals $corner $arrival
        }
      }
    }
    $iterator finish
  }
  return $arrivals
}

# At each corner, the late and early arrival at the reference register, and
# the earliest and latest late arrival at any other flop or RAM clock pin less
# the reference's, as summary lines. Setup between partitions depends on the
# late arrivals at their references and hold on the early ones. The failures
# are appended to the list named failures_name.
proc ldw_report_insertion { channel failures_name } {
  upvar 1 $failures_name failures
  if { [catch { ldw_reference_pin } reference] } {
    lappend failures "no reference register"
    return
  }
  puts $channel "reference_pin [get_full_name $reference]"

  # The path iterator only sees arrivals that a timing query has found
  worst_slack -max
  set reference_arrivals [ldw_clock_arrivals $reference]
  set reference_early [ldw_clock_arrivals $reference min]
  set pins [all_registers -clock_pins]
  foreach corner {WC BC} {
    if { ![dict exists $reference_arrivals $corner] || ![dict exists $reference_early $corner] } {
      lappend failures "no clock arrival at the reference register at $corner"
      continue
    }
    set base [dict get $reference_arrivals $corner]
    set spread_min ""
    set spread_max ""
    set ram_max ""
    set unclocked 0
    foreach pin $pins {
      set arrivals [ldw_clock_arrivals $pin]
      if { ![dict exists $arrivals $corner] } {
        incr unclocked
        continue
      }
      set spread [expr { [dict get $arrivals $corner] - $base }]
      if { $spread_min eq "" || $spread < $spread_min } { set spread_min $spread }
      if { $spread_max eq "" || $spread > $spread_max } { set spread_max $spread }
      set master [get_property [get_cells -of_objects $pin] ref_name]
      if { [string match fakeram* $master] && ($ram_max eq "" || $spread > $ram_max) } {
        set ram_max $spread
      }
    }
    if { $unclocked > 0 } {
      lappend failures "$unclocked register clock pins without a clock arrival at $corner"
    }
    puts $channel [format "insertion_reference_%s %.1f" $corner $base]
    puts $channel [format "insertion_reference_early_%s %.1f" $corner \
      [dict get $reference_early $corner]]
    puts $channel [format "spread_min_%s %.1f" $corner $spread_min]
    puts $channel [format "spread_max_%s %.1f" $corner $spread_max]
    if { $ram_max eq "" } {
      puts $channel "spread_ram_max_$corner none"
    } else {
      puts $channel [format "spread_ram_max_%s %.1f" $corner $ram_max]
    }
  }
}
