syn/units/tic_qualifier_layout.sv
