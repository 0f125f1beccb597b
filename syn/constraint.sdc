# Pecos-TIADC timing constraints, in ps

# 360 MHz
create_clock -name clk -period 2778 [get_ports clk]

# Reference jitter and the skew still to come from the clock tree
set_clock_uncertainty -setup 100 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# The sub-ADC array, the radio controller and the APB fabric launch every
# input from a flop on clk next to the block, so inputs settle within a third
# of the period and change no earlier than a fast clock-to-q after the edge.
set_input_delay -max 900 -clock clk $data_inputs
set_input_delay -min 20 -clock clk $data_inputs

# Every output is captured by a flop on clk after a short wire. We keep a
# third of the period for that wire and setup, and cover a receiver hold time
# of up to 20 ps.
set_output_delay -max 900 -clock clk $data_outputs
set_output_delay -min -20 -clock clk $data_outputs
