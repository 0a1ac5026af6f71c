# Clock insertion of a placed partition, for the chip's clock tree
#
# We give the earliest and latest clock arrival at any flop or macro clock
# pin. The latest arrival over both corners is the slow corner's and the
# earliest the fast corner's, so they are labelled WC and BC.
proc ldw_report_insertion { channel } {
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
  if { $late_min eq "" } {
    error "no clocked register to report the insertion of"
  }
  puts $channel [format "insertion_min_WC %.1f" $late_min]
  puts $channel [format "insertion_max_WC %.1f" $late_max]
  puts $channel [format "insertion_min_BC %.1f" $early_min]
  puts $channel [format "insertion_max_BC %.1f" $early_max]
}
