syn/units/tic_capture_layout.sv
