dv/checkers/tic_datapath_checker.sv
dv/checkers/tic_coef_bank_checker.sv
dv/checkers/tic_apb_checker.sv
dv/checkers/tic_seq_checker.sv
dv/checkers/tic_datapath_bind.sv
dv/checkers/tic_host_bind.sv
dv/checkers/tic_qualifier_checker.sv
dv/checkers/tic_capture_checker.sv
dv/checkers/tic_lane_sums_checker.sv
dv/checkers/tic_stats_checker.sv
dv/checkers/tic_loop_checker.sv
dv/checkers/tic_loop_step_checker.sv
dv/checkers/tic_monitor_checker.sv
dv/checkers/tic_cover_checker.sv
dv/checkers/tic_cal_bind.sv
dv/checkers/tic_loop_commit_probe.sv
