[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 10
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --compat=vcs tic_pkg.sv tic_bank_if.sv tic_coef_if.sv tic_clock_gate.sv tic_coef_bank.sv tic_coef_bank_layout.sv tic_coef_bank_formal.sv --top tic_coef_bank_formal
prep -top tic_coef_bank_formal
simplemap t:$logic_and
opt_expr
formalff -declockgate
opt_clean
select -assert-none t:$dlatch t:$adlatch

[files]
rtl/tic_pkg.sv
rtl/tic_bank_if.sv
rtl/tic_coef_if.sv
rtl/tic_clock_gate.sv
rtl/tic_coef_bank.sv
syn/units/tic_coef_bank_layout.sv
dv/formal/tic_coef_bank_formal.sv
