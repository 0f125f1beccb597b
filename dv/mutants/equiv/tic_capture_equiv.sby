# Capture unit against its mutant, unbounded by k-induction
#
# Run from the repository root with MUTANT_RTL naming the folder that holds
# tic_capture_mutant.sv. The task names the registers the mutant may hold
# apart: gap, pending (the pending start and the open schedule) or
# candidate (the candidate pipe).

[tasks]
gap
pending
candidate

[options]
mode prove
depth 2
multiclock on

[engines]
smtbmc bitwuzla

[script]
gap: read_slang --compat=vcs -G Free="gap" tic_pkg.sv tic_cal_ctrl_if.sv tic_word_if.sv tic_window_if.sv tic_clock_gate.sv tic_majority.sv tic_carry_chain.sv tic_capture.sv tic_capture_mutant.sv tic_capture_equiv.sv --top tic_capture_equiv
pending: read_slang --compat=vcs -G Free="pending" tic_pkg.sv tic_cal_ctrl_if.sv tic_word_if.sv tic_window_if.sv tic_clock_gate.sv tic_majority.sv tic_carry_chain.sv tic_capture.sv tic_capture_mutant.sv tic_capture_equiv.sv --top tic_capture_equiv
candidate: read_slang --compat=vcs -G Free="candidate" tic_pkg.sv tic_cal_ctrl_if.sv tic_word_if.sv tic_window_if.sv tic_clock_gate.sv tic_majority.sv tic_carry_chain.sv tic_capture.sv tic_capture_mutant.sv tic_capture_equiv.sv --top tic_capture_equiv
prep -top tic_capture_equiv

[files]
rtl/tic_pkg.sv
rtl/tic_cal_ctrl_if.sv
rtl/tic_word_if.sv
rtl/tic_window_if.sv
rtl/tic_clock_gate.sv
rtl/tic_majority.sv
rtl/tic_carry_chain.sv
rtl/tic_capture.sv
${MUTANT_RTL}/tic_capture_mutant.sv
dv/mutants/equiv/tic_capture_equiv.sv
