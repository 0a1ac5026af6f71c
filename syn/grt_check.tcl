# Timing of a globally routed partition, before detailed routing
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_1_grt.odb 5_1_grt.sdc
set_propagated_clock [all_clocks]

source $::env(LDW_SYN_DIR)/insertion.tcl

set failures {}
set block [ord::get_db_block]

# Parasitics
if { [grt::have_routes] } {
  estimate_parasitics -global_routing
} else {
  lappend failures "no global routes in 5_1_grt.odb"
}

# The routes in the database carry no overflow figure, so we take it from the
# last congestion table in the global routing log. Only the first full route
# prints one, and the incremental reroutes after repair print none.
set overflow ""
set log_file $::env(LOG_DIR)/5_1_grt.log
if { [file exists $log_file] } {
  set channel [open $log_file]
  foreach line [split [read $channel] "\n"] {
    regexp {^Total\s.*\s(\d+)\s*/\s*(\d+)\s*/\s*(\d+)\s*$} $line -> max_h max_v overflow
  }
  close $channel
}
if { $overflow eq "" } {
  lappend failures "no overflow figure in the global routing log"
} elseif { $overflow > 0 } {
  lappend failures "global routing overflow $overflow"
}

# Summary, one value per line
set summary [open $::env(REPORTS_DIR)/grt_summary.txt w]
puts $summary [format "cells %d" [llength [$block getInsts]]]
puts $summary [format "area_um2 %.1f" [expr { [rsz::design_area] * 1e12 }]]
puts $summary "overflow [expr { $overflow eq {} ? {missing} : $overflow }]"
ldw_report_insertion $summary failures

# Slack, total negative slack and failing endpoints per corner
foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    set slack [worst_slack -$min_max -corner $corner]
    set tns [total_negative_slack -$min_max -corner $corner]
    set violating [dict create]
    foreach path [find_timing_paths -path_delay $min_max -corner $corner -slack_max 0 \
        -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
      if { [get_property $path slack] < 0 } {
        dict set violating [get_full_name [get_property $path endpoint]] 1
      }
    }
    puts $summary [format "%s_ws_%s %.1f" $check $corner $slack]
    puts $summary [format "%s_tns_%s %.1f" $check $corner $tns]
    puts $summary [format "%s_violations_%s %d" $check $corner [dict size $violating]]

    set worst [find_timing_paths -path_delay $min_max -corner $corner -group_path_count 1 -sort_by_slack]
    if { [llength $worst] == 0 } {
      puts $summary "${check}_path_$corner missing"
      lappend failures "no $check path at $corner"
    } else {
      set path [lindex $worst 0]
      puts $summary [format "%s_path_%s %s -> %s" $check $corner \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }

    if { $slack < 0 } {
      lappend failures [format "%s slack %.1f ps at %s" $check $slack $corner]
    }
  }
}
puts $summary "detailed routing: not run"

sta::redirect_file_begin $::env(REPORTS_DIR)/grt_timing.rpt
foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 5 -digits 1
  report_checks -path_delay min -corner $corner -group_path_count 5 -digits 1
}
sta::redirect_file_end

foreach failure $failures {
  puts $summary "failure $failure"
}
puts $summary [expr { [llength $failures] == 0 ? "PASS" : "FAIL" }]
close $summary
