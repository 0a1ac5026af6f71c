# Sign-off checks of a routed partition
source $::env(SCRIPTS_DIR)/load.tcl
# A standing layout is checked again against the current constraints, which
# pnr-recheck copies beside the result
if { [env_var_equals LDW_RECHECK 1] } {
  load_design 6_final.odb 6_recheck.sdc
} else {
  load_design 6_final.odb 6_final.sdc
}
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

source $::env(LDW_SYN_DIR)/insertion.tcl
source $::env(LDW_SYN_DIR)/ports.tcl

set failures {}

# Routing
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
if { $unrouted > 0 } {
  lappend failures "$unrouted nets unrouted"
}

set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set drc_count -1
if { ![file exists $drc_file] } {
  lappend failures "no router DRC report"
} else {
  set channel [open $drc_file]
  set drc_count [regexp -all {violation type} [read $channel]]
  close $channel
  if { $drc_count > 0 } {
    lappend failures "$drc_count router DRC violations"
  }
}

# Summary, one value per line
set summary [open $::env(REPORTS_DIR)/pnr_summary.txt w]
puts $summary [format "cells %d" [llength [[ord::get_db_block] getInsts]]]
puts $summary [format "area_um2 %.1f" [expr { [rsz::design_area] * 1e12 }]]
puts $summary [format "unrouted_nets %d" $unrouted]
puts $summary [format "drc_violations %d" $drc_count]
ldw_report_insertion $summary failures
foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    set slack [worst_slack -$min_max -corner $corner]
    set tns [total_negative_slack -$min_max -corner $corner]
    puts $summary [format "%s_ws_%s %.1f" $check $corner $slack]
    puts $summary [format "%s_tns_%s %.1f" $check $corner $tns]
    if { $slack < 0 } {
      lappend failures [format "%s slack %.1f ps at %s" $check $slack $corner]
    }
  }
}

ldw_report_ports $summary failures 1

sta::redirect_file_begin $::env(REPORTS_DIR)/pnr_timing.rpt
foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 5 -digits 1
  report_checks -path_delay min -corner $corner -group_path_count 5 -digits 1
}
sta::redirect_file_end

# A missing line fails, so that a section that did not run is never a pass
close $summary
set channel [open $::env(REPORTS_DIR)/pnr_summary.txt]
set written [read $channel]
close $channel
set keys {cells area_um2 unrouted_nets drc_violations reference_pin port_load_min_fF
  port_input_slew_min_ps port_slew_max_ps port_slew_limit_ps port_slew_violations}
foreach corner {WC BC} {
  lappend keys insertion_reference_$corner insertion_reference_early_$corner \
    spread_min_$corner spread_max_$corner spread_ram_max_$corner setup_ws_$corner \
    setup_tns_$corner hold_ws_$corner hold_tns_$corner
}
foreach key $keys {
  if { ![regexp -line "^$key \\S" $written] } {
    lappend failures "no $key in the summary"
  }
}

set summary [open $::env(REPORTS_DIR)/pnr_summary.txt a]
foreach failure $failures {
  puts $summary "failure $failure"
}
puts $summary [expr { [llength $failures] == 0 ? "PASS" : "FAIL" }]
close $summary
