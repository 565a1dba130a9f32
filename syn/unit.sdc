# times in ps, the unit of the ASAP7 cell libraries

set clock_period 1875

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# port budgets
# Every unit is timed alone with the same shares of the period, so that a path
# from one unit to another has a quarter of the period in the driving unit, 65%
# in the receiving one and a tenth for the wire between them. The minimum
# delays are those of the top's constraints.
set input_delay_max [expr {0.35 * $clock_period}]
set input_delay_min 40
set output_delay_max [expr {0.75 * $clock_period}]
set output_delay_min -20

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -max $input_delay_max -clock clk_i $data_inputs
set_input_delay -min $input_delay_min -clock clk_i $data_inputs
set_output_delay -max $output_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]

# port drive and load (fF)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# reset
# A unit's reset comes from the top's reset synchronizer, which drives every
# flop through one unbuffered net until the reset tree is built, so recovery and
# removal are not timed and only data pins are.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]
