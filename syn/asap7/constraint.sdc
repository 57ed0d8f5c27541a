# CLOCK
set clk_period 1739
set setup_uncertainty 50
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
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

# PORT BUDGET
# A path from a flop of one unit to a flop of another spends time in both
# units, on the top-level wire and in the skew between the two clocks, and
# the sum must fit one period less the setup uncertainty. Each unit keeps
# 35 % of the period on its own side of a port and the port delays give the
# other 65 % to the outside. Two units then take 1217.3 ps, which leaves
# 100 ps of wire, 50 ps of skew and 321.7 ps for a feedthrough between them
# with its second wire. In okn_top the same rule holds the PCIe bridge, the
# FTL and firmware to 35 % on their side of every port.
set own_share 0.35
set wire_delay 100
set unit_skew 50
set io_max [expr {$clk_period * (1 - $own_share)}]

# A neighbour's flop changes an input no earlier than its fastest clock to Q
# (about 20 ps at the fast corner), and an output must hold for the
# neighbour's hold time (about 10 ps), both measured from the reference pin.
set input_min 20
set output_min -10
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $io_max -reference_pin $reference_pin $data_inputs
set_input_delay -clock clk -min $input_min -reference_pin $reference_pin $data_inputs
set_output_delay -clock clk -max $io_max -reference_pin $reference_pin [all_outputs]
set_output_delay -clock clk -min $output_min -reference_pin $reference_pin [all_outputs]

# FEEDTHROUGHS
# A combinational path from an input to an output (a ready that depends on
# the other side's valid) gets what the two 35 % sides, two wires, the skew
# and the setup uncertainty leave of the period, 221.7 ps. It is timed
# against an ideal virtual clock of that period. A max delay would not do,
# because it keeps the reference pin's insertion delay in the arrival and
# not in the required time, which takes 100 to 250 ps from the budget. The
# clk check of the same paths would ask for 130 % of the period and is cut.
set feedthrough_max [expr {$clk_period * (1 - 2 * $own_share) - $setup_uncertainty - $unit_skew \
  - 2 * $wire_delay}]
create_clock -name feedthrough -period $feedthrough_max
set_input_delay -clock feedthrough 0 -add_delay $data_inputs
set_output_delay -clock feedthrough 0 -add_delay [all_outputs]
set_false_path -from [get_clocks clk] -to [get_clocks feedthrough]
set_false_path -from [get_clocks feedthrough] -to [get_clocks clk]
set_false_path -from [get_clocks clk] -through $data_inputs -through [all_outputs] -to [get_clocks clk]

# DRIVE AND LOAD
# The flow buffers every port of a unit with BUFx2, so a neighbour's output
# reaches an input through one. An output drives the neighbour's port buffer
# and a few flops, taken as four D pins of DFFHQNx1 (0.52 fF each), plus
# 100 um of top-level wire at 0.173 fF/um, the wire delay allowed above.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
set_load [expr {4 * 0.52 + 100 * 0.173}] [all_outputs]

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

# CUT PINS
# The pins of a piece's cut instances (OKN_PNR_CUT) are ports named after
# the instance. A net that passes only buffers between two ports, with a
# cut pin at either end, is the parent's wire carrying rst_n or a bus into
# or out of a cut instance. It holds no logic of the piece, so its path is
# cut rather than timed as a feedthrough. Every path through a gate keeps
# the port delays above, so the piece still keeps to its 35 % on its side
# of each cut pin, and its own logic between two ports is still a
# feedthrough. The delay of the wire itself is left to the assembled unit
# and is timed by neither piece.
proc cut_port {port instances} {
  foreach instance $instances {
    if {[string match "${instance}_*" [get_full_name $port]]} {
      return 1
    }
  }
  return 0
}

proc wire_source {output} {
  set starts [get_fanin -to $output -flat -startpoints_only]
  if {[llength $starts] != 1 || ![get_property [lindex $starts 0] is_port]} {
    return {}
  }
  foreach cell [get_fanin -to $output -flat -only_cells] {
    if {![get_property $cell is_hierarchical] && ![get_property $cell is_buffer]} {
      return {}
    }
  }
  return [get_ports [get_full_name [lindex $starts 0]]]
}

set cut_instances {}
if {[info exists ::env(OKN_PNR_CUT)]} {
  set cut_instances $::env(OKN_PNR_CUT)
}
if {[llength $cut_instances] > 0} {
  foreach output [all_outputs] {
    set input [wire_source $output]
    if {$input ne {} && ([cut_port $output $cut_instances] || [cut_port $input $cut_instances])} {
      set_false_path -from $input -to $output
    }
  }
}
