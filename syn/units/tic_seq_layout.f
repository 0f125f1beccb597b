syn/units/tic_seq_layout.sv
