# CLOCK
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
# Hold is checked on one edge, so jitter drops out and only the difference
# between the router's parasitics and the extracted ones is left to cover.
set_clock_uncertainty -hold 20 [get_clocks clk]

# CLOCK REFERENCE FOR THE PORTS
# Port delays are taken from the clock pin of one of the design's own flops.
# The neighbouring units sit on the same clock tree and see about the same
# insertion delay, so once the clock is propagated the port delays move with
# it and hold repair no longer buffers every input against the insertion
# delay. Before clock tree synthesis the pin is ideal and the delays are
# plain. A macro clock pin is avoided because its insertion delay differs.
set reference_pin {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set master [get_property [get_cells -of_objects $pin] ref_name]
  if {[string match "*DFF*" $master]} {
    set reference_pin $pin
    break
  }
}
if {$reference_pin eq {}} {
  error "no flop clock pin to take the port delays from"
}

# PORT DELAYS
# Maximum delays leave 70 % of the period to the neighbour. A neighbour's
# flop changes an input no earlier than its fastest clock to Q (about 20 ps
# at the fast corner), and an output must hold for the neighbour's hold
# time (about 10 ps), both measured from the reference pin.
set io_max [expr {$clk_period * 0.30}]
set input_min 20
set output_min -10
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $io_max -reference_pin $reference_pin $data_inputs
set_input_delay -clock clk -min $input_min -reference_pin $reference_pin $data_inputs
set_output_delay -clock clk -max $io_max -reference_pin $reference_pin [all_outputs]
set_output_delay -clock clk -min $output_min -reference_pin $reference_pin [all_outputs]

# RESET
# In okn_top the reset port only feeds the synchronizer, whose flops take it
# asynchronously, so no path from it is timed. A unit laid out alone gets its
# reset from that synchronizer's last flop, so there it is timed like a data
# input and the recovery and removal checks apply.
if {[current_design] eq "okn_top"} {
  set_false_path -from [get_ports rst_n]
} else {
  set_input_delay -clock clk -max $io_max -reference_pin $reference_pin [get_ports rst_n]
  set_input_delay -clock clk -min $input_min -reference_pin $reference_pin [get_ports rst_n]
}
