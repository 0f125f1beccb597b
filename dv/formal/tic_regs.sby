[tasks]
prove
cover

[options]
multiclock off
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --compat=vcs -G Properties="writes" tic_pkg.sv tic_clock_gate.sv tic_apb_if.sv tic_host_if.sv tic_stat_rd_if.sv tic_regs.sv tic_apb_requester_formal.sv tic_regs_formal.sv --top tic_regs_formal
prep -top tic_regs_formal
simplemap t:$logic_and
opt_expr
formalff -declockgate
opt_clean
select -assert-none t:$dlatch t:$adlatch

[files]
rtl/tic_pkg.sv
rtl/tic_clock_gate.sv
rtl/tic_apb_if.sv
rtl/tic_host_if.sv
rtl/tic_stat_rd_if.sv
rtl/tic_regs.sv
dv/formal/tic_apb_requester_formal.sv
dv/formal/tic_regs_formal.sv
