# times in ps, the unit of the ASAP7 cell libraries

set clock_period 1875

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# port budgets
# The neighbouring blocks launch and capture every port from flops. The maximum
# delays give the far flop's clock-to-out or setup and the wire between the
# blocks at the slow corner. The minimum input delay is the far flop's fastest
# clock-to-out with no wire, and the negative minimum output delay is the hold
# time of the far flop.
set input_delay_max 400
set input_delay_min 40
set output_delay_max 400
set output_delay_min -20

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -max $input_delay_max -clock clk_i $data_inputs
set_input_delay -min $input_delay_min -clock clk_i $data_inputs
set_output_delay -max $output_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]

# exceptions
# The packer gates its registered flit valid with the link state and the fence in the cycle the
# flit leaves, so those inputs reach the valid through one gate, which is given 150 ps here. The
# list of exceptions is in the microarchitecture under "Pipelining".
set gate_delay_max 150
set gated_inputs [get_ports -quiet {link_up_i* fence_i}]
set gated_outputs [get_ports -quiet {link_tx_valid_o* tx_valid_o}]
if {[llength $gated_inputs] > 0 && [llength $gated_outputs] > 0} {
  set_max_delay [expr {$input_delay_max + $gate_delay_max + $output_delay_max}] \
    -from $gated_inputs -to $gated_outputs
}

# port drive and load (fF)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# reset
# rst_ni is asynchronous and only reaches the reset synchronizer. The
# synchronized reset drives every flop through one unbuffered net until the
# reset tree is built, so recovery and removal are not timed and only data pins
# are.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]
