syn/units/tic_stats_layout.sv
