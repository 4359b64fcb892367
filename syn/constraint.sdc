# =============================================================================
# constraint.sdc : 400 MHz core clock and port delays
# =============================================================================

# The whole block, or one unit alone for make synth-unit
current_design $::env(DESIGN_NAME)

set clk_name      core_clock
set clk_port_name clk_i
# ASAP7 cells time in picoseconds
set clk_period    2500
set io_max_pct    0.30
set io_min_pct    0.02

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty 50 [get_clocks $clk_name]

# Reset deassertion is synchronized outside the block
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]

set_input_delay  -max [expr {$clk_period * $io_max_pct}] -clock $clk_name $data_inputs
set_input_delay  -min [expr {$clk_period * $io_min_pct}] -clock $clk_name $data_inputs
set_output_delay -max [expr {$clk_period * $io_max_pct}] -clock $clk_name [all_outputs]
set_output_delay -min [expr {$clk_period * $io_min_pct}] -clock $clk_name [all_outputs]

set_input_delay  -max [expr {$clk_period * $io_max_pct}] -clock $clk_name [get_ports rst_ni]
set_input_delay  -min [expr {$clk_period * $io_min_pct}] -clock $clk_name [get_ports rst_ni]
