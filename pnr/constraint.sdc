# times in ps, the unit of the ASAP7 cell libraries

# Clock, port budgets, same-cycle exchanges, drive, load and reset come from the
# unit constraints of synthesis, so that a unit is laid out against the same
# neighbours that synthesis times it with.
source $::env(UNIT_SDC)

set_clock_uncertainty 20 [get_clocks clk_i]

# reset
# The clock tree step lifts the reset's two exceptions of the unit constraints,
# so recovery and removal are timed from there to sign-off.
