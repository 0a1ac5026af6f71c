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

# The other unit launches from a register, so its output cannot change
# earlier than a clock-to-output delay after the edge
set input_min 50
set output_min 50

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# A ready that a unit computes from the valids it receives passes through it
# without a register. Such a path has the sender's and receiver's shares as
# above and 225 ps inside this unit, with 50 ps of wire on each side, so it
# still fits in one cycle. At most one unit on any path may pass a signal
# through this way.
set feedthrough_max 225
set_max_delay [expr { $input_max + $feedthrough_max + $output_max }] \
  -from $inputs -to [all_outputs]
