# 320 MHz, times in picoseconds
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
set input_max 1000
set input_min 50
set output_max 1000
set output_min 50

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
