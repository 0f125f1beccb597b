rtl/tic_pkg.sv
rtl/tic_csa_tree_pkg.sv
rtl/tic_apb_if.sv
rtl/tic_host_if.sv
rtl/tic_bank_if.sv
rtl/tic_coef_if.sv
rtl/tic_tap_if.sv
rtl/tic_stat_rd_if.sv
rtl/tic_cal_ctrl_if.sv
rtl/tic_word_if.sv
rtl/tic_window_if.sv
rtl/tic_stat_loop_if.sv
rtl/tic_loop_if.sv
rtl/tic_input.sv
rtl/tic_lane.sv
rtl/tic_skew_diff.sv
rtl/tic_skew_mac.sv
rtl/tic_datapath.sv
rtl/tic_clock_gate.sv
rtl/tic_full_adder.sv
rtl/tic_majority.sv
rtl/tic_csa.sv
rtl/tic_csa_tree.sv
rtl/tic_booth_row.sv
rtl/tic_carry_chain.sv
rtl/tic_ripple_add.sv
rtl/tic_array_multiplier.sv
rtl/tic_coef_bank.sv
rtl/tic_crc.sv
rtl/tic_regs.sv
rtl/tic_seq.sv
rtl/tic_ram_sp.sv
rtl/tic_qualifier.sv
rtl/tic_capture.sv
rtl/tic_lane_sums.sv
rtl/tic_stats.sv
rtl/tic_loop_alu.sv
rtl/tic_monitor.sv
rtl/tic_loop_status.sv
rtl/tic_loop_program_rom.sv
rtl/tic_loop_program.sv
rtl/tic_loop.sv
rtl/tic_top.sv
