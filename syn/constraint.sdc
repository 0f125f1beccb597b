# Pecos-TIADC timing constraints, in ps

# 360 MHz
create_clock -name clk -period 2778 [get_ports clk]

# Reference jitter and the skew still to come from the clock tree
set_clock_uncertainty -setup 100 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# The flops around the block hang on the same clock tree as ours, so the port
# delays count from the clock at our input register instead of the clock port.
# Before clock tree synthesis the two are the same. Counted from the port, the
# 0.5 ns insertion delay of the tree would call for hold buffers on every
# input and take the same time from every output path.
set reference [get_pins -quiet {u_datapath/u_input/valid*/CLK}]
if {![llength $reference]} {
  # The same flop in a flat netlist, or with the units kept
  set reference [get_pins -quiet {u_datapath.u_input.valid*/CLK u_datapath.u_input/valid*/CLK}]
}
if {[llength $reference]} {
  set reference_pin [list -reference_pin [lindex $reference 0]]
} elseif {![info exists ::env(DESIGN_NAME)] || $::env(DESIGN_NAME) eq "tic_top"} {
  error "constraint.sdc: no clock pin of the input register for the port delays"
} else {
  # A unit laid out alone has no such register, but its neighbours hang on
  # the same tree, so we count from a flop of its own. We take one on the
  # clock net that feeds most of its flops, because after clock tree
  # synthesis most flops sit near that flop's latency. Counted from the port,
  # the lane sums need more hold buffers than the flow may insert. The
  # qualifier and the input stage have an adc_valid port of their own, so we
  # tell the block by its name above.
  set flops_by_net [dict create]
  foreach pin [all_registers -edge_triggered -clock_pins] {
    dict lappend flops_by_net [get_full_name [get_nets -of_objects $pin]] [get_full_name $pin]
  }
  set reference_flops {}
  dict for {net flops} $flops_by_net {
    if {[llength $flops] > [llength $reference_flops]} {
      set reference_flops $flops
    }
  }
  if {![llength $reference_flops]} {
    error "constraint.sdc: no flop in the unit for the port delays"
  }
  set reference_pin [list -reference_pin [get_pins [lindex [lsort $reference_flops] 0]]]
}

# The sub-ADC array, the radio controller and the APB fabric launch every
# input from a flop on clk next to the block, so inputs settle within a third
# of the period and change no earlier than a fast clock-to-q after the edge.
set_input_delay -max 900 -clock clk {*}$reference_pin $data_inputs
set_input_delay -min 20 -clock clk {*}$reference_pin $data_inputs

# Every output is captured by a flop on clk after a short wire. We keep a
# third of the period for that wire and setup, and cover a receiver hold time
# of up to 20 ps.
set_output_delay -max 900 -clock clk {*}$reference_pin $data_outputs
set_output_delay -min -20 -clock clk {*}$reference_pin $data_outputs

# Port electrical environment. Each input is driven from a flop next to the
# block through a buffer-sized stage, and each output sees a short wire of
# about 10 um (1.7 fF at the platform's 0.17 fF/um) and a flop's D pin
# (0.5 fF). Without these the placer and repair see ideal input edges and
# unloaded outputs, and the combinational APB outputs look faster than they
# are.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.2 $data_outputs
