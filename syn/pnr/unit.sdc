# Times in picoseconds, the unit of the ASAP7 libraries.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk_i]

# PORT BUDGET
# Every port but the clock crosses to another unit or leaves the block, and each crossing
# gets one period. The driving unit must present its output by 60% of the period and hold
# it until 5% after the edge. The receiving unit sees its inputs arrive at 40% at the
# latest and 5% at the earliest. The two shares overlap by a fifth of the period, because
# unit outputs leave from registers or through a short select, and a path that passes
# straight through a unit (a ready to the AXI ports, say) still gets a fifth of the period.
set input_max [expr {0.40 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.40 * $clock_period}]
set output_min [expr {-0.05 * $clock_period}]

# The reset is deasserted synchronously to clk_i outside the block, so it is timed as data
# like every other input.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Ports are driven and loaded like a unit input of the neighbour behind a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
