# ==============================================================================
# dmd_top.sdc : one 575 MHz clock and port budgets
# ==============================================================================

# ------------------------------------------------------------------------------
# Clock (ASAP7 times are in ps)
# ------------------------------------------------------------------------------
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# ------------------------------------------------------------------------------
# Port budgets
# ------------------------------------------------------------------------------
set port_inputs  [all_inputs -no_clocks]
set port_outputs [all_outputs]

# The top leaves a fifth of the period outside on each side. A unit run
# (port_budget, or PORT_BUDGET in the environment, set to unit) instead sees a
# register in the next unit on every port between units, so the logic before
# its first register and after its last is timed. A unit port named as a port
# of the top (the bus and stream interfaces and irq) is wired to that port, so
# it keeps the top budget.
if {![info exists port_budget]} {
  set port_budget top
  if {[info exists ::env(PORT_BUDGET)]} {
    set port_budget $::env(PORT_BUDGET)
  }
}

set top_delay_max       350
set register_clock_to_q 100
set register_setup      40
set wire_allowance      150

set top_port_names {apb_p* chan_t* vec_t* prior_t* rec_t* irq}

if {$port_budget eq "unit"} {
  set input_delay_max  [expr {$register_clock_to_q + $wire_allowance}]
  set output_delay_max [expr {$register_setup + $wire_allowance}]
} else {
  set input_delay_max  $top_delay_max
  set output_delay_max $top_delay_max
}

set_input_delay  -clock clk -max $input_delay_max  $port_inputs
set_input_delay  -clock clk -min 40                $port_inputs
set_output_delay -clock clk -max $output_delay_max $port_outputs
set_output_delay -clock clk -min 10                $port_outputs

# Top ports of a unit
if {$port_budget eq "unit"} {
  set top_inputs  [get_ports -quiet -filter "direction == input" $top_port_names]
  set top_outputs [get_ports -quiet -filter "direction == output" $top_port_names]
  if {[llength $top_inputs] > 0} {
    set_input_delay -clock clk -max $top_delay_max $top_inputs
  }
  if {[llength $top_outputs] > 0} {
    set_output_delay -clock clk -max $top_delay_max $top_outputs
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $port_inputs
set_load 4 $port_outputs

# ------------------------------------------------------------------------------
# Exceptions
# ------------------------------------------------------------------------------

# At the top rst_n is the raw asynchronous reset and feeds only the reset
# synchronizer, so it is not timed. In a unit run the port carries the
# synchronized reset from a register in the top, so it keeps the input delay
# above and is timed to the clears (recovery and removal) and as data.
if {$port_budget ne "unit"} {
  set_false_path -from [get_ports rst_n]
}
