# Clock insertion of a placed partition, for the chip's clock tree
#
# The port hold budgets assume that the chip balances every partition's flops
# to one insertion (syn/constraint.sdc). We give the insertion at the
# reference flop and the earliest and latest at any flop or macro clock pin.
# The latest arrival over both corners is the slow corner's and the earliest
# the fast corner's, so they are labelled WC and BC.
source $::env(LDW_SYN_DIR)/reference_pin.tcl

proc ldw_report_insertion { channel } {
  set reference [ldw_reference_pin]
  set late_min ""
  set late_max ""
  set early_min ""
  set early_max ""
  foreach pin [all_registers -clock_pins] {
    set late [get_property $pin arrival_max_rise]
    set early [get_property $pin arrival_min_rise]
    if { $late_min eq "" || $late < $late_min } { set late_min $late }
    if { $late_max eq "" || $late > $late_max } { set late_max $late }
    if { $early_min eq "" || $early < $early_min } { set early_min $early }
    if { $early_max eq "" || $early > $early_max } { set early_max $early }
  }
  puts $channel "reference_pin [get_full_name $reference]"
  puts $channel [format "insertion_reference_WC %.1f" [get_property $reference arrival_max_rise]]
  puts $channel [format "insertion_min_WC %.1f" $late_min]
  puts $channel [format "insertion_max_WC %.1f" $late_max]
  puts $channel [format "insertion_reference_BC %.1f" [get_property $reference arrival_min_rise]]
  puts $channel [format "insertion_min_BC %.1f" $early_min]
  puts $channel [format "insertion_max_BC %.1f" $early_max]
}
