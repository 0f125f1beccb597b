`verilator_config

// Checkers and unit bench tops are not RTL and are never measured. Line
// counters inside checker functions would also make the assertions that
// call them side-effecting. Their cover properties are still counted.
coverage_off -file "*dv/checkers/*"
coverage_off -file "*dv/unit/*"
