# Hold repair after clock tree synthesis and global routing. A partition with
# more port bits than cells needs a hold buffer or two on most input
# registers, which is over the resizer's default of 20% new buffers, so we
# allow as many buffers as there are cells.
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper { args } {
  repair_timing_helper_stock {*}$args -max_buffer_percent 100
}

# Port buffers pushed away from their pins, upsized before the clock tree
# step's detailed placement
source [file join [file dirname [info script]] port_buffers.tcl]
rename clock_tree_synthesis clock_tree_synthesis_ports
proc clock_tree_synthesis { args } {
  clock_tree_synthesis_ports {*}$args
  ldw_resize_placed_port_buffers
}
