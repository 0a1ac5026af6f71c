# Output port buffers, after the resizer and before detailed placement
#
# Every output drives the 18.25 fF of its first wire segment, and no port may
# be slower than 100 ps (syn/constraint.sdc, port drive and load). The
# resizer counts an output port over that limit as a violation, but mends it
# neither by upsizing the port buffer nor by moving it, and global placement
# leaves a port buffer up to 30 µm inside the pin, where the BUFx2 that
# buffer_ports inserts gives up to 215 ps at the pin. So we move the buffer of
# every output port next to its pin and upsize it until the estimate at the
# pin is under 80 ps, which leaves 20 ps for the routed wire. Detailed
# placement then legalizes the moved buffers, and the wire that grows on the
# buffer's input is timed and repaired like any other inside the partition.
set ::ldw_port_slew_target 80
set ::ldw_port_buffer_sizes {BUFx4f_ASAP7_75t_R BUFx6f_ASAP7_75t_R BUFx8_ASAP7_75t_R
  BUFx12f_ASAP7_75t_R}

proc ldw_place_port_buffers { } {
  global ldw_port_slew_target ldw_port_buffer_sizes
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set buffers {}
  foreach bterm [$block getBTerms] {
    if { [$bterm getIoType] != "OUTPUT" } {
      continue
    }
    set net [$bterm getNet]
    if { $net == "NULL" || [llength [$net getBTerms]] != 1 } {
      continue
    }
    set iterms [$net getITerms]
    if { [llength $iterms] != 1 || ![[lindex $iterms 0] isOutputSignal] } {
      continue
    }
    set inst [[lindex $iterms 0] getInst]
    set master [[$inst getMaster] getName]
    if { ![string match BUF* $master] } {
      continue
    }
    if { [lsearch -exact $ldw_port_buffer_sizes $master] < 0 } {
      replace_cell [$inst getName] [lindex $ldw_port_buffer_sizes 0]
    }
    set pin [$bterm getBBox]
    set master [$inst getMaster]
    set x [expr { ([$pin xMin] + [$pin xMax]) / 2 - [$master getWidth] / 2 }]
    set y [expr { ([$pin yMin] + [$pin yMax]) / 2 - [$master getHeight] / 2 }]
    set x [expr { min(max($x, [$core xMin]), [$core xMax] - [$master getWidth]) }]
    set y [expr { min(max($y, [$core yMin]), [$core yMax] - [$master getHeight]) }]
    $inst setLocation $x $y
    $inst setPlacementStatus PLACED
    lappend buffers [list $inst [get_ports [$bterm getName]]]
  }

  set upsized 0
  for { set round 1 } { $round < [llength $ldw_port_buffer_sizes] } { incr round } {
    estimate_parasitics -placement
    set slow 0
    foreach buffer $buffers {
      lassign $buffer inst port
      set slew [expr { max([get_property $port slew_max_rise], [get_property $port slew_max_fall]) }]
      if { $slew <= $ldw_port_slew_target } {
        continue
      }
      set size [lsearch -exact $ldw_port_buffer_sizes [[$inst getMaster] getName]]
      if { $size + 1 < [llength $ldw_port_buffer_sizes] } {
        replace_cell [$inst getName] [lindex $ldw_port_buffer_sizes [expr { $size + 1 }]]
        incr upsized
        incr slow
      }
    }
    if { $slow == 0 } {
      break
    }
  }
  estimate_parasitics -placement
  set over 0
  foreach buffer $buffers {
    lassign $buffer inst port
    if { max([get_property $port slew_max_rise], [get_property $port slew_max_fall]) \
      > $ldw_port_slew_target } {
      incr over
    }
  }
  puts "ldw port buffers: [llength $buffers] moved to their pins, $upsized upsizes,\
    $over over ${ldw_port_slew_target} ps"
}

ldw_place_port_buffers
