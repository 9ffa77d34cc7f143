# ==============================================================================
# dmd_top.sdc : one 575 MHz clock and port budgets
# ==============================================================================

# ------------------------------------------------------------------------------
# Clock (ASAP7 times are in ps)
# ------------------------------------------------------------------------------
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# ------------------------------------------------------------------------------
# Port budgets: a fifth of the period outside, and a short hold path
# ------------------------------------------------------------------------------
set port_inputs  [all_inputs -no_clocks]
set port_outputs [all_outputs]

set_input_delay  -clock clk -max 350 $port_inputs
set_input_delay  -clock clk -min 40  $port_inputs
set_output_delay -clock clk -max 350 $port_outputs
set_output_delay -clock clk -min 10  $port_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $port_inputs
set_load 4 $port_outputs

# ------------------------------------------------------------------------------
# Exceptions
# ------------------------------------------------------------------------------

# rst_n reaches only the asynchronous clear of the reset synchronizer. Its
# assertion is asynchronous by design and its release is retimed there, so no
# path from the port has a clock relation.
set_false_path -from [get_ports rst_n]
