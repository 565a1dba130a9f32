# times in ps, the unit of the ASAP7 cell libraries

set clock_period 1875

create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 20 [get_clocks clk_i]

# port budgets
# Each port is launched or captured by a flop of the neighbouring unit. The
# maximum delays leave that flop's clock-to-out or setup and the wire between
# the units at the slow corner. The minimum input delay is the fastest
# clock-to-out with no wire, and the negative minimum output delay is the far
# flop's hold time.
set input_delay_max 400
set input_delay_min 40
set output_delay_max 400
set output_delay_min -20

set inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk_i $inputs
set_input_delay -min $input_delay_min -clock clk_i $inputs
set_output_delay -max $output_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]

# port drive and load (fF)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# reset
# The reset reaches every flop on one unbuffered net until placement buffers it,
# so only data pins are timed before then. The clock tree step lifts both
# exceptions, and recovery and removal are timed from there to sign-off.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]
