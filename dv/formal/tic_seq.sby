[tasks]
prove
cover

[options]
multiclock off
prove: mode prove
cover: mode cover
cover: depth 56

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --compat=vcs tic_pkg.sv tic_clock_gate.sv tic_host_if.sv tic_bank_if.sv tic_cal_ctrl_if.sv tic_loop_if.sv tic_crc.sv tic_seq.sv tic_seq_layout.sv tic_seq_formal.sv --top tic_seq_formal
prep -top tic_seq_formal
simplemap t:$logic_and
opt_expr
formalff -declockgate
opt_clean
select -assert-none t:$dlatch t:$adlatch

[files]
rtl/tic_pkg.sv
rtl/tic_clock_gate.sv
rtl/tic_host_if.sv
rtl/tic_bank_if.sv
rtl/tic_cal_ctrl_if.sv
rtl/tic_loop_if.sv
rtl/tic_crc.sv
rtl/tic_seq.sv
syn/units/tic_seq_layout.sv
dv/formal/tic_seq_formal.sv
