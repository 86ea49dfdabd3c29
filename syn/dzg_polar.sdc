# =============================================================================
# dzg_polar.sdc : polar decoder constraints, 384 MHz aclk
# =============================================================================

# Times in ps and loads in fF, the units of the ASAP7 libraries

# The clock, port budgets and reset are those of the other two decoders.
# They are written out here rather than sourced, because the layout flow
# copies this file into its results folder and reads it from there.

# =============================================================================
# Clock
# =============================================================================

set clk_name          aclk
set clk_period        2604
set clk_setup_margin  50
set clk_hold_margin   20
set clk_transition    20

create_clock -name $clk_name -period $clk_period [get_ports aclk]
set_clock_uncertainty -setup $clk_setup_margin [get_clocks $clk_name]
set_clock_uncertainty -hold  $clk_hold_margin  [get_clocks $clk_name]
set_clock_transition  $clk_transition          [get_clocks $clk_name]

# =============================================================================
# Port budgets
# =============================================================================

# The neighbouring blocks are taken to use a fifth of the period on each side
set in_delay_max   520
set in_delay_min   30
set out_delay_max  520
set out_delay_min  0
set in_transition  40
set out_load       2.0

set data_inputs  [delete_from_list [all_inputs] [get_ports {aclk aresetn}]]
set data_outputs [all_outputs]

set_input_delay  -max $in_delay_max  -clock $clk_name $data_inputs
set_input_delay  -min $in_delay_min  -clock $clk_name $data_inputs
set_output_delay -max $out_delay_max -clock $clk_name $data_outputs
set_output_delay -min $out_delay_min -clock $clk_name $data_outputs

set_input_transition $in_transition $data_inputs
set_load             $out_load      $data_outputs

# =============================================================================
# Exceptions
# =============================================================================

# aresetn asserts asynchronously and is released through dzg_reset_sync, so
# the port itself has no timed path.
set_input_delay -max 0 -clock $clk_name [get_ports aresetn]
set_input_delay -min 0 -clock $clk_name [get_ports aresetn]
set_false_path -from [get_ports aresetn]
