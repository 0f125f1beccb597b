dv/checkers/tic_datapath_checker.sv
dv/checkers/tic_coef_bank_checker.sv
dv/checkers/tic_apb_checker.sv
dv/checkers/tic_seq_checker.sv
dv/checkers/tic_datapath_bind.sv
dv/checkers/tic_host_bind.sv
