[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8
multiclock off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang --compat=vcs -D TIC_LOOP_LAYER=3 tic_pkg.sv tic_cal_ctrl_if.sv tic_stat_loop_if.sv tic_loop_if.sv tic_clock_gate.sv tic_full_adder.sv tic_majority.sv tic_carry_chain.sv tic_ripple_add.sv tic_loop_alu.sv tic_monitor.sv tic_loop_status.sv tic_loop_program_rom.sv tic_loop_program.sv tic_loop.sv tic_loop_layout.sv tic_loop_formal.sv --top tic_loop_formal
cover: read_slang --compat=vcs -D TIC_LOOP_LAYER=3 -D TIC_LOOP_COVER tic_pkg.sv tic_cal_ctrl_if.sv tic_stat_loop_if.sv tic_loop_if.sv tic_clock_gate.sv tic_full_adder.sv tic_majority.sv tic_carry_chain.sv tic_ripple_add.sv tic_loop_alu.sv tic_monitor.sv tic_loop_status.sv tic_loop_program_rom.sv tic_loop_program.sv tic_loop.sv tic_loop_layout.sv tic_loop_formal.sv --top tic_loop_formal
prep -top tic_loop_formal
simplemap t:$logic_and
opt_expr
formalff -declockgate
opt_clean
select -assert-none t:$dlatch t:$adlatch

[files]
rtl/tic_pkg.sv
rtl/tic_cal_ctrl_if.sv
rtl/tic_stat_loop_if.sv
rtl/tic_loop_if.sv
rtl/tic_clock_gate.sv
rtl/tic_full_adder.sv
rtl/tic_majority.sv
rtl/tic_carry_chain.sv
rtl/tic_ripple_add.sv
rtl/tic_loop_alu.sv
rtl/tic_monitor.sv
rtl/tic_loop_status.sv
rtl/tic_loop_program_rom.sv
rtl/tic_loop_program.sv
rtl/tic_loop.sv
syn/units/tic_loop_layout.sv
dv/formal/tic_loop_formal.sv
