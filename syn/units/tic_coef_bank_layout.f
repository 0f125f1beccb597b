syn/units/tic_coef_bank_layout.sv
