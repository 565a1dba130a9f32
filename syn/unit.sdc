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

# same-cycle exchanges
# A port-to-port path of a unit is one cycle from a neighbour's flop to a flop,
# so it gets a maximum delay of its own in place of the two port budgets. Each
# budget below is the unit's share, what is left of the period after the
# drive and capture logic of the neighbours, a tenth of the period for each
# wire and 100 ps of clock-to-out and setup, at 45 ps per logic level. The
# microarchitecture lists them under "Pipelining".
proc exchange {marker budget from to} {
  global input_delay_max output_delay_max
  if {[llength [get_ports -quiet $marker]] == 0} {
    return
  }
  set inputs [get_ports -quiet $from]
  set outputs [get_ports -quiet $to]
  if {[llength $inputs] > 0 && [llength $outputs] > 0} {
    set_max_delay [expr {$input_delay_max + $budget + $output_delay_max}] -from $inputs -to $outputs
  }
}

# packer: its flit valid gated by the link state and the fence, one gate
exchange tx_valid_o 150 {link_up_i* fence_i} {link_tx_valid_o* tx_valid_o}

# home tracker: the unpacker's request (9 levels) and its queue pop (6)
exchange link_req_ready_o 725 {link_req_valid_i*} {link_req_ready_o*}

# home tracker: the unpacker's request (9) and the snoop engine's hold match (7)
exchange link_req_ready_o 680 {link_req_valid_i* link_req_msg_i*} {alloc_valid_o alloc_addr_o*}

# The snoop engine's release follows the snoop filter's ready, so one cycle runs
# from the engine's filter request through the filter, the engine, the tracker
# and on to the engine's free mask, over four wires. The 710 ps that it leaves
# after the engine's 2 and 5 levels are shared by the filter's 3 and the
# tracker's 7 cells.

# home tracker: the snoop engine's pins (11) or release, and its free mask (5)
exchange link_req_ready_o 495 {entry_pin_i* seq_release_ready_i} {seq_release_valid_o free_valid_o}

# snoop filter: registered requests (0), the snoop engine's release on to the tracker
exchange req_addr_i 210 {req_valid_i* req_addr_i*} {req_ready_o*}

# port drive and load (fF)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# reset
# A unit's reset comes from the top's reset synchronizer, which drives every
# flop through one unbuffered net until the reset tree is built, so recovery and
# removal are not timed and only data pins are.
set_false_path -from [get_ports rst_ni]
set_false_path -to [all_registers -async_pins]
