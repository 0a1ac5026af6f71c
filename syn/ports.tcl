# Port drive, load and slew limit of a partition

# Writes the port lines of a summary and adds a failure for each constraint
# that is not in force. Without them an output is timed into no load and an
# input from an ideal edge. The slew limit is read back from the constraints
# as OpenSTA holds them. Slew violations fail only where the ports are
# already buffered.
proc ldw_report_ports { channel failures_name fail_on_slew } {
  upvar 1 $failures_name failures
  set port_loads {}
  set input_slews {}
  set port_slews {}
  foreach port [concat [delete_from_list [all_inputs] [get_ports clk]] [all_outputs]] {
    set slew [expr { max([get_property $port slew_max_rise], [get_property $port slew_max_fall]) }]
    lappend port_slews $slew
    if { [get_property $port direction] == "input" } {
      lappend input_slews $slew
    } else {
      lappend port_loads [sta::capacitance_sta_ui [sta::port_ext_pin_cap $port max]]
    }
  }

  set port_limits {}
  set constraints_file $::env(REPORTS_DIR)/port_constraints.sdc
  write_sdc -no_timestamp $constraints_file
  set constraints [open $constraints_file]
  foreach line [split [read $constraints] "\n"] {
    if { [regexp {^set_max_transition (\S+) \[get_ports } $line -> limit] } {
      lappend port_limits $limit
    }
  }
  close $constraints

  sta::redirect_string_begin
  report_check_types -max_slew -violators
  set slew_report [sta::redirect_string_end]
  set slew_violations 0
  foreach line [split $slew_report "\n"] {
    if { [regexp {^(\S+)\s+\S+\s+\S+\s+\S+ \(VIOLATED\)} $line -> pin] && ![string match */* $pin] } {
      incr slew_violations
    }
  }

  set load_min 0
  if { [llength $port_loads] > 0 } {
    set load_min [tcl::mathfunc::min {*}$port_loads]
  }
  set input_slew_min 0
  if { [llength $input_slews] > 0 } {
    set input_slew_min [tcl::mathfunc::min {*}$input_slews]
  }
  set slew_max 0
  if { [llength $port_slews] > 0 } {
    set slew_max [tcl::mathfunc::max {*}$port_slews]
  }

  puts $channel [format "port_load_min_fF %.2f" $load_min]
  puts $channel [format "port_input_slew_min_ps %.1f" $input_slew_min]
  puts $channel [format "port_slew_max_ps %.1f" $slew_max]
  if { [llength $port_limits] > 0 } {
    puts $channel [format "port_slew_limit_ps %.1f" [tcl::mathfunc::min {*}$port_limits]]
  } else {
    puts $channel "port_slew_limit_ps none"
    lappend failures "no slew limit on the ports"
  }
  puts $channel [format "port_slew_violations %d" $slew_violations]
  if { $load_min <= 0 } {
    lappend failures "an output port has no load"
  }
  if { $input_slew_min <= 0 } {
    lappend failures "an input port has an ideal edge"
  }
  if { $fail_on_slew && $slew_violations > 0 } {
    lappend failures "$slew_violations ports over their slew limit"
  }
}
