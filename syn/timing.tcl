# Setup timing of the synthesized netlist at the slow corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/synth_timing_wc.rpt
report_checks -corner WC -path_delay max -group_path_count 5 -fields {fanout} -digits 1 > $report
report_checks -corner WC -path_delay max -format slack_only -digits 1 >> $report

# Register to register alone, so the I/O budget assumptions of the SDC do
# not hide the core paths
set core_report $::env(REPORTS_DIR)/synth_timing_core_wc.rpt
report_checks -corner WC -path_delay max -from [all_registers] -to [all_registers] \
  -fields {fanout} -digits 1 > $core_report
report_checks -corner WC -path_delay max -from [all_registers] -to [all_registers] \
  -format slack_only -digits 1 >> $core_report
