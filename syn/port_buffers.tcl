# Output port buffers next to their pins and sized for the port slew limit
#
# Every output drives the 18.25 fF of its first wire segment, and no port may
# be slower than 100 ps (syn/constraint.sdc, port drive and load). The
# resizer counts an output port over that limit as a violation, but mends it
# neither by upsizing the port buffer nor by moving it, and global placement
# leaves a port buffer up to 30 µm inside the pin, where the BUFx2 that
# buffer_ports inserts gives up to 215 ps at the pin. So after the resizer we
# move the buffer of every output port next to its pin and upsize it until
# the estimate at the pin is under 80 ps, which leaves 20 ps for the routed
# wire. Detailed placement then legalizes the moved buffers, and the wire that
# grows on the buffer's input is timed and repaired like any other inside the
# partition.
#
# At a crowded pin edge detailed placement can push a buffer 20 µm away from
# its pin, where a BUFx4f gives up to 119 ps at the pin. So before the clock
# tree step legalizes the cells again, we upsize every port buffer that is
# over the target where it now stands.
set ::ldw_port_slew_target 80
set ::ldw_port_buffer_sizes {BUFx4f_ASAP7_75t_R BUFx6f_ASAP7_75t_R BUFx8_ASAP7_75t_R
  BUFx12f_ASAP7_75t_R}

# The single buffer that drives each output port, as {instance port terminal}
proc ldw_port_buffers { } {
  set buffers {}
  foreach bterm [[ord::get_db_block] getBTerms] {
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
    if { ![string match BUF* [[$inst getMaster] getName]] } {
      continue
    }
    lappend buffers [list $inst [get_ports [$bterm getName]] $bterm]
  }
  return $buffers
}

proc ldw_port_slew { port } {
  return [expr { max([get_property $port slew_max_rise], [get_property $port slew_max_fall]) }]
}

# Upsizes the buffers over the target a step at a time, gives the count
proc ldw_size_port_buffers { buffers } {
  global ldw_port_slew_target ldw_port_buffer_sizes
  set upsized 0
  for { set round 1 } { $round < [llength $ldw_port_buffer_sizes] } { incr round } {
    estimate_parasitics -placement
    set slow 0
    foreach buffer $buffers {
      lassign $buffer inst port
      if { [ldw_port_slew $port] <= $ldw_port_slew_target } {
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
  return $upsized
}

proc ldw_count_slow_ports { buffers } {
  global ldw_port_slew_target
  estimate_parasitics -placement
  set over 0
  foreach buffer $buffers {
    if { [ldw_port_slew [lindex $buffer 1]] > $ldw_port_slew_target } {
      incr over
    }
  }
  return $over
}

proc ldw_place_port_buffers { } {
  global ldw_port_slew_target ldw_port_buffer_sizes
  set core [[ord::get_db_block] getCoreArea]
  set buffers [ldw_port_buffers]
  foreach buffer $buffers {
    lassign $buffer inst port bterm
    if { [lsearch -exact $ldw_port_buffer_sizes [[$inst getMaster] getName]] < 0 } {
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
  }
  set upsized [ldw_size_port_buffers $buffers]
  puts "ldw port buffers: [llength $buffers] moved to their pins, $upsized upsizes,\
    [ldw_count_slow_ports $buffers] over ${ldw_port_slew_target} ps"
}

proc ldw_resize_placed_port_buffers { } {
  global ldw_port_slew_target
  set buffers [ldw_port_buffers]
  set slow [ldw_count_slow_ports $buffers]
  set upsized [ldw_size_port_buffers $buffers]
  puts "ldw port buffers after placement: $slow over ${ldw_port_slew_target} ps, $upsized upsizes,\
    [ldw_count_slow_ports $buffers] over after"
}
