[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 90

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --compat=vcs tic_pkg.sv tic_cal_ctrl_if.sv tic_word_if.sv tic_window_if.sv tic_clock_gate.sv tic_majority.sv tic_carry_chain.sv tic_capture.sv tic_capture_layout.sv tic_capture_formal.sv --top tic_capture_formal
prep -top tic_capture_formal
simplemap t:$logic_and
opt_expr
formalff -declockgate
opt_clean
select -assert-none t:$dlatch t:$adlatch

[files]
rtl/tic_pkg.sv
rtl/tic_cal_ctrl_if.sv
rtl/tic_word_if.sv
rtl/tic_window_if.sv
rtl/tic_clock_gate.sv
rtl/tic_majority.sv
rtl/tic_carry_chain.sv
rtl/tic_capture.sv
syn/units/tic_capture_layout.sv
dv/formal/tic_capture_formal.sv
