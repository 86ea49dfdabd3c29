# =============================================================================
# dzg_polar_unit_synth.sdc : one polar decoder unit alone, clk at 384 MHz
# =============================================================================

# A unit is timed alone before the block is built around it. Its ports meet
# other units' registers, so each side of a port path is given a fifth of the
# period, as at the block's own ports.

set clk_name          clk
set clk_period        2604

create_clock -name $clk_name -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks $clk_name]
set_clock_uncertainty -hold  20 [get_clocks $clk_name]
set_clock_transition  20        [get_clocks $clk_name]

set data_inputs  [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set data_outputs [all_outputs]

set_input_delay  -max 520 -clock $clk_name $data_inputs
set_input_delay  -min 30  -clock $clk_name $data_inputs
set_output_delay -max 520 -clock $clk_name $data_outputs
set_output_delay -min 0   -clock $clk_name $data_outputs
set_input_transition 40  $data_inputs
set_load             2.0 $data_outputs

# The unit's reset comes from a synchronizer in the top level
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
