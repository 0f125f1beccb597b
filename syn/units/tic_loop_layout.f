syn/units/tic_loop_layout.sv
