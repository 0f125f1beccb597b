syn/units/tic_lane_sums_layout.sv
