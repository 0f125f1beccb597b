`verilator_config

// The package serves every unit and the testbench, so any one build leaves
// some of its constants unused
lint_off -rule UNUSEDPARAM -file "*/tic_pkg.sv"

// The platform's RAM macro model is read only to check the macro build's
// connections. Its specify block and timing notifier are not ours to change.
lint_off -rule SPECIFYIGN -file "*/fakeram_32x46.v"
lint_off -rule UNUSEDSIGNAL -file "*/fakeram_32x46.v"

// The clock gate cell is linted against its port view, which has no body
lint_off -rule UNUSEDSIGNAL -file "*/asap7_icg.v"
lint_off -rule UNDRIVEN -file "*/asap7_icg.v"
