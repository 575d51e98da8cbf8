# 320 MHz on ASAP7, times in picoseconds
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 60 [get_clocks clk]

# Port budgets: the back end and L2 launch from flops, so a third of the cycle
# is left for wiring on each side.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max [expr {$clk_period * 0.33}] -clock clk $data_inputs
set_input_delay -min 40 -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * 0.33}] -clock clk [all_outputs]
set_output_delay -min 40 -clock clk [all_outputs]

# The reset is asserted asynchronously and released by the core's own
# synchronizer, so only its recovery is timed.
set_false_path -hold -from [get_ports rst_ni]
set_input_delay -max [expr {$clk_period * 0.33}] -clock clk [get_ports rst_ni]
