# CLOCK
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
# Hold is checked on one edge, so jitter drops out and only the difference
# between the router's parasitics and the extracted ones is left to cover.
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT DELAYS
# Ports face flops of the neighbouring units on the same clock tree, whose
# insertion delay at the fast corner is about 60 ps for a unit of a few
# thousand cells. An input therefore arrives no earlier than that plus 20 ps
# of clock to output, and an output must hold for that plus 10 ps of hold
# time. Without the insertion delay every input needs a hold buffer.
set input_min 80
set output_min -70
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr {$clk_period * 0.30}] $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max [expr {$clk_period * 0.30}] [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# RESET
# In okn_top the reset port only feeds the synchronizer, whose flops take it
# asynchronously, so no path from it is timed. A unit laid out alone gets its
# reset from that synchronizer's last flop, so there it is timed like a data
# input and the recovery and removal checks apply.
if {[current_design] eq "okn_top"} {
  set_false_path -from [get_ports rst_n]
} else {
  set_input_delay -clock clk -max [expr {$clk_period * 0.30}] [get_ports rst_n]
  set_input_delay -clock clk -min $input_min [get_ports rst_n]
}
