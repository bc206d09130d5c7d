# Times in picoseconds, the unit of the ASAP7 libraries.
set clock_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]

# The reset is deasserted synchronously to clk_i outside the block, so it is timed as data.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
