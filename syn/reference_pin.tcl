# The register that stands for the clock insertion of the partition
#
# The first positive-edge flop by name is taken, so the SDC and the sign-off
# scripts pick the same one on the same netlist. Any flop will do, because
# the clock tree brings every flop of a partition to within its skew of the
# others, and the sign-off reports that spread.
proc ldw_reference_pin {} {
  set pins [dict create]
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if { [string match DFFH* [get_property $cell ref_name]] } {
      dict set pins [get_full_name $pin] $pin
    }
  }
  if { [dict size $pins] == 0 } {
    error "no positive-edge flop to time the port hold budgets against"
  }
  return [dict get $pins [lindex [lsort [dict keys $pins]] 0]]
}
