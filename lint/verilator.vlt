`verilator_config

// The package serves every unit and the testbench, so any one build leaves
// some of its constants unused
lint_off -rule UNUSEDPARAM -file "*/tic_pkg.sv"
