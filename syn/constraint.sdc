# 320 MHz, times in picoseconds
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets. Every partition is laid out with the same budgets, so a path
# between two units adds up as the sender's register to output (at most
# clock_period - output_max = 1,400 ps), the wire between the partitions
# (325 ps) and the receiver's input to register (at most
# clock_period - input_max = 1,400 ps), which is one cycle.
set input_max 1725
set output_max 1725

# Hold share. A port may change no earlier than 50 ps after the edge (a
# clock-to-output delay at the fast corner), so inputs are timed for hold from
# there and every output must hold that long, which a negative minimum output
# delay asks for. The receiver's own clock tree is not in this share, so its
# input registers get hold buffers (syn/repair_hook.tcl).
set input_min 50
set output_min -50

# Table lookups. The dispatch unit drives the instrument and participant
# indices straight from registers and cfg returns the active table entry and
# the instrument's fault halt without one, so these ports get their own
# shares. The index leaves dispatch within 425 ps of the edge at its clock
# port (about 225 ps of clock insertion, a clock-to-output of about 100 ps at
# the slow corner and a buffer), cfg has 1,200 ps between its wires, and the
# reader in dispatch 850 ps after the entry arrives. Both ends of the lookup
# sit behind the same dispatch clock tree, so the reader gets the insertion
# back at its capturing register. 425 + 325 + 1,200 + 325 + 850 is one
# cycle. The patterns match only in the cfg and dispatch partitions.
set table_driver_max 425
set table_wire_max 325
set table_cfg_max 1200
set table_reader_max 850
set table_index_max [expr { $table_driver_max + $table_wire_max }]
set table_entry_max [expr { $clock_period - $table_index_max - $table_cfg_max }]
set table_inputs {}
set table_outputs {}
foreach port [get_ports -quiet {tables.inst_index* tables.part_index*}] {
  if {[get_property $port direction] == "input"} {
    lappend table_inputs $port
  } else {
    lappend table_outputs $port
  }
}
foreach port [get_ports -quiet {tables.inst_entry* tables.part_entry* tables.fault_halt*}] {
  if {[get_property $port direction] == "output"} {
    lappend table_outputs $port
  } else {
    lappend table_inputs $port
  }
}

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]
set plain_inputs [delete_from_list [delete_from_list $inputs $table_inputs] [get_ports rst_n]]
set plain_outputs [delete_from_list $outputs $table_outputs]
set_input_delay -max $input_max -clock clk $plain_inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk $plain_outputs
set_output_delay -min $output_min -clock clk $outputs

# The reset comes from the system's reset synchronizer through a buffer tree,
# not from a unit's logic, so it arrives within 1,000 ps of the edge. Its
# paths to the outputs (every valid and ready is held low while rst_n is low)
# are timed by the clock like any input, not as a pass-through.
set_input_delay -max 1000 -clock clk [get_ports rst_n]

# In cfg the index is an input and the entry an output, in dispatch the other
# way round
foreach port $table_inputs {
  if {[string match {*_index*} [get_name $port]]} {
    set_input_delay -max $table_index_max -clock clk $port
  } else {
    set_input_delay -max [expr { $clock_period - $table_reader_max }] -clock clk $port
  }
}
foreach port $table_outputs {
  if {[string match {*_index*} [get_name $port]]} {
    set_output_delay -max [expr { $clock_period - $table_driver_max }] -clock clk $port
  } else {
    set_output_delay -max $table_entry_max -clock clk $port
  }
}

# A ready that a unit computes from the valids it receives passes through it
# without a register. Such a path has the sender's and receiver's shares as
# above and 225 ps inside this unit, with 50 ps of wire on each side, so it
# still fits in one cycle. At most one unit on any path may pass a signal
# through this way. A table lookup is timed by the clock alone.
set feedthrough_max 225
set_max_delay [expr { $input_max + $feedthrough_max + $output_max }] \
  -from $plain_inputs -to $plain_outputs

# Bucket store handshakes. A store ready is worked out from this cycle's
# requests, the port's own included, because a walk read is answered exactly
# one cycle after it is taken and so cannot wait in a skid. Every bucket
# request therefore passes through the store to every ready, in about 800 ps,
# which is far more than a pass-through gets above. The clients drive their
# requests from registers and use the readies in a few gates, so these ports
# get their own shares: 975 ps from the client's clock port to its request
# port, 325 ps of wire, 975 ps in the store, 325 ps of wire and 525 ps from
# the ready to the client's register. 975 + 325 + 975 + 325 + 525 is one
# cycle. The sender share holds about 225 ps of clock insertion, while the
# receiver gets its own insertion back at the capturing register.
set bucket_sender_max 975
set bucket_wire_max 325
set bucket_store_max 975
set bucket_receiver_max [expr { $clock_period - $bucket_sender_max - 2 * $bucket_wire_max \
  - $bucket_store_max }]

# Store side. The level and oid servers have upd and prg ports too, so the
# section keys on the walk ports, which only the bucket store has.
if {[llength [get_ports -quiet {walk0.req_ready}]] > 0} {
  set bucket_requests {}
  set bucket_readies {}
  foreach port [get_ports -quiet {walk0.req* walk1.req* upd.req* prg.req*}] {
    if {[get_property $port direction] == "input"} {
      lappend bucket_requests $port
    } else {
      lappend bucket_readies $port
    }
  }
  set_input_delay -max [expr { $bucket_sender_max + $bucket_wire_max }] -clock clk \
    $bucket_requests
  set_output_delay -max [expr { $bucket_wire_max + $bucket_receiver_max }] -clock clk \
    $bucket_readies
  set_max_delay $clock_period -from $bucket_requests -to $bucket_readies
}

# Client side, in update (bucket), walk_context and purge (bkt). The purge
# also sees each accepted request as upd_bucket_valid and walk_bucket_valid.
set bucket_client_requests {}
set bucket_client_readies [get_ports -quiet {upd_bucket_valid walk_bucket_valid*}]
foreach port [get_ports -quiet {bucket.req* bkt.req*}] {
  if {[get_property $port direction] == "output"} {
    lappend bucket_client_requests $port
  } else {
    lappend bucket_client_readies $port
  }
}
if {[llength $bucket_client_requests] > 0} {
  set_output_delay -max [expr { $clock_period - $bucket_sender_max }] -clock clk \
    $bucket_client_requests

  # The walk context drops its request valid with rst_n, which arrives at
  # 1,000 ps. The store holds every ready low while rst_n is low, so such a
  # request is never taken, and we keep the plain 400 ps inside the client
  # for that path. The limit is 3,550 ps, with 1,000 ps in and 2,150 ps out.
  set_max_delay [expr { 2 * $clock_period - $output_max - $bucket_sender_max }] \
    -from [get_ports rst_n] -to $bucket_client_requests
}
if {[llength $bucket_client_readies] > 0} {
  set_input_delay -max [expr { $clock_period - $bucket_receiver_max }] -clock clk \
    $bucket_client_readies
}

# The update glue turns the ready into the accept of each context entry
# (bkt_accept), and the update_context partition is laid out on its own. The
# glue and its wires to the eight entries take 250 ps of the receiver share,
# about 225 ps before placement, which leaves the entry 275 ps.
set bucket_glue_max 250
set bucket_accepts [get_ports -quiet {bkt_accept}]
if {[llength $bucket_accepts] > 0} {
  set_input_delay -max [expr { $clock_period - $bucket_receiver_max + $bucket_glue_max }] \
    -clock clk $bucket_accepts
}
