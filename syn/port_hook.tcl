# Output port buffers, after the resizer and before detailed placement
source [file join [file dirname [info script]] port_buffers.tcl]

ldw_place_port_buffers
