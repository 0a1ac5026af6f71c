# Timing of the synthesized netlist at both corners
source $::env(SCRIPTS_DIR)/load.tcl
if { [env_var_equals LDW_RECHECK 1] } {
  load_design 1_synth.odb 1_recheck.sdc
} else {
  load_design 1_synth.odb 1_synth.sdc
}

# The reset net is not buffered until placement, so its fanout of several
# thousand flops would hide every real path to a register. Those paths are
# timed in the layout. Its paths to the outputs stay timed here, because a
# valid or ready gated with rst_n must fit its port class.
set_false_path -from [get_ports rst_n] -to [all_registers -data_pins]

# Yosys leaves nets of several hundred macro pins on one buffer, which would
# swamp the report with slew. We buffer them as the floorplan step does.
repair_design

set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  incr cells
  if { [[$inst getMaster] isBlock] } {
    incr macros
  }
}

# Port drive and load. Without them an output is timed into no load and an
# input from an ideal edge, so each must be in force. The slew limit is read
# back from the constraints as OpenSTA holds them.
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
set channel [open $constraints_file]
foreach line [split [read $channel] "\n"] {
  if { [regexp {^set_max_transition (\S+) \[get_ports } $line -> limit] } {
    lappend port_limits $limit
  }
}
close $channel
sta::redirect_string_begin
report_check_types -max_slew -violators
set slew_report [sta::redirect_string_end]
set port_slew_violations 0
foreach line [split $slew_report "\n"] {
  if { [regexp {^(\S+)\s+\S+\s+\S+\s+\S+ \(VIOLATED\)} $line -> pin] && ![string match */* $pin] } {
    incr port_slew_violations
  }
}

# Paths
set report $::env(REPORTS_DIR)/synth_timing.rpt
sta::redirect_file_begin $report
foreach corner {WC BC} {
  puts "Setup, corner $corner"
  report_checks -path_delay max -corner $corner -group_path_count 10 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1
  puts "Hold, corner $corner"
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    -endpoint_path_count 1 -digits 1
}

# The worst endpoints often share one path, so we also list the worst path
# between every pair of units or top-level ports, among the 20,000 worst
# endpoints at the slow corner
puts "Worst setup path per unit pair, corner WC"
set pairs [dict create]
foreach path [find_timing_paths -path_delay max -corner WC -group_path_count 20000 \
    -endpoint_path_count 1 -sort_by_slack] {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set pair [regsub -all {\[[^]]*\]} "[lindex [split $start /] 0] [lindex [split $end /] 0]" ""]
  if { ![dict exists $pairs $pair] && [dict size $pairs] < 20 } {
    dict set pairs $pair 1
    puts [format "%8.1f  %s -> %s" [get_property $path slack] $start $end]
  }
}
sta::redirect_file_end

# Summary
set summary $::env(REPORTS_DIR)/synth_summary.txt
set out [open $summary w]
puts $out [format "cells %d" $cells]
puts $out [format "macros %d" $macros]
foreach corner {WC BC} {
  puts $out [format "setup_ws_%s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $out [format "hold_ws_%s %.1f" $corner [worst_slack -min -corner $corner]]
}
puts $out [format "setup_tns %.1f" [sta::time_sta_ui [sta::total_negative_slack_cmd max]]]
puts $out [format "setup_violations %d" [sta::endpoint_violation_count max]]
set failures {}
set port_load_min 0
if { [llength $port_loads] > 0 } {
  set port_load_min [tcl::mathfunc::min {*}$port_loads]
}
set input_slew_min 0
if { [llength $input_slews] > 0 } {
  set input_slew_min [tcl::mathfunc::min {*}$input_slews]
}
set port_slew_max 0
if { [llength $port_slews] > 0 } {
  set port_slew_max [tcl::mathfunc::max {*}$port_slews]
}
puts $out [format "port_load_min_fF %.2f" $port_load_min]
puts $out [format "port_input_slew_min_ps %.1f" $input_slew_min]
puts $out [format "port_slew_max_ps %.1f" $port_slew_max]
if { [llength $port_limits] > 0 } {
  puts $out [format "port_slew_limit_ps %.1f" [tcl::mathfunc::min {*}$port_limits]]
} else {
  puts $out "port_slew_limit_ps none"
  lappend failures "no slew limit on the ports"
}
puts $out [format "port_slew_violations %d" $port_slew_violations]
if { $port_load_min <= 0 } {
  lappend failures "an output port has no load"
}
if { $input_slew_min <= 0 } {
  lappend failures "an input port has an ideal edge"
}
foreach failure $failures {
  puts $out "failure $failure"
}

# Hold is repaired after clock tree synthesis, and the ports are buffered
# after placement, so only setup and the port constraints decide here
set passed [expr { [worst_slack -max -corner WC] >= 0 && [llength $failures] == 0 }]
puts $out [expr { $passed ? "PASS" : "FAIL" }]
close $out
