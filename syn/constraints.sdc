# Stanwood-PRML timing constraints, one 80 MHz clock, shared by every unit and the top

set clk_name clk_i
set clk_period 12.5

# Port budgets in ns, as a share of the period left to the logic outside the block
set input_delay_max 2.5
set input_delay_min 0.5
set output_delay_max 2.5
set output_delay_min 0.0

create_clock -name $clk_name -period $clk_period [get_ports clk_i]
# Jitter moves both edges of a hold check together, so hold keeps only a skew allowance on
# top of the propagated clocks
set_clock_uncertainty -setup 0.25 [get_clocks $clk_name]
set_clock_uncertainty -hold 0.05 [get_clocks $clk_name]

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -max $input_delay_max -clock $clk_name $data_inputs
set_input_delay -min $input_delay_min -clock $clk_name $data_inputs
set_output_delay -max $output_delay_max -clock $clk_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]
