# Timing of the synthesized netlist at both corners
source $::env(SCRIPTS_DIR)/load.tcl
source $::env(LDW_SYN_DIR)/ports.tcl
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
ldw_report_ports $out failures 0
foreach failure $failures {
  puts $out "failure $failure"
}

# Hold is repaired after clock tree synthesis, and the ports are buffered
# after placement, so only setup and the port constraints decide here
set passed [expr { [worst_slack -max -corner WC] >= 0 && [llength $failures] == 0 }]
puts $out [expr { $passed ? "PASS" : "FAIL" }]
close $out
