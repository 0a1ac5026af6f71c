# 320 MHz, times in picoseconds
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max 1000 -clock clk $inputs
set_input_delay -min 50 -clock clk $inputs
set_output_delay -max 1000 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# Reset is synchronous and registered at every flop it reaches
set_input_delay -max 1000 -clock clk [get_ports rst_n]
set_input_delay -min 50 -clock clk [get_ports rst_n]
