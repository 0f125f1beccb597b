syn/units/tic_regs_layout.sv
