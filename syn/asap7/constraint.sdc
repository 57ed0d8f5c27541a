# CLOCK
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr {$clk_period * 0.30}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {$clk_period * 0.30}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The reset port only feeds the synchronizer, whose flops take it asynchronously,
# so no path from it is timed.
set_false_path -from [get_ports rst_n]
