# Reference register of the port budgets

# The first positive-edge flop by name, so that the SDC and the sign-off pick
# the same register on the same netlist. The clock tree brings every flop of
# the partition to within its own spread of this one, and the sign-off
# reports that spread.
proc ldw_reference_pin {} {
  set pins [dict create]
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if { [string match DFFH* [get_property $cell ref_name]] } {
      dict set pins [get_full_name $pin] $pin
    }
  }
  if { [dict size $pins] == 0 } {
    error "no positive-edge flop to time the ports against"
  }
  return [dict get $pins [lindex [lsort [dict keys $pins]] 0]]
}
