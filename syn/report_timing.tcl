# =============================================================================
# report_timing.tcl : worst setup paths of the synthesized netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc
set report $::env(MHJ_REPORT)

# Summary
set file [open $report w]
puts $file "instances    [llength [get_cells -hierarchical *]]"
puts $file "macros       [llength [get_cells -hierarchical -filter is_memory==1 *]]"
close $file
report_worst_slack -max -digits 1 >> $report
report_tns -digits 1 >> $report

# Count violations only after the reports above have updated timing, because
# the count alone crashes OpenSTA.
set file [open $report a]
puts $file "violations   [sta::endpoint_violation_count max]"
close $file

# Ten worst endpoints, then each path in full. Setup is worst at WC.
report_checks -path_delay max -group_path_count 10 \
  -endpoint_path_count 1 -format end >> $report
report_checks -path_delay max -group_path_count 10 \
  -endpoint_path_count 1 -fields {fanout} -digits 1 >> $report

# Combinational paths from input to output ports
report_checks -path_delay max -from [all_inputs] -to [all_outputs] \
  -group_path_count 5 -fields {fanout} -digits 1 >> $report

# Hash table dispatch window, entry state back to entry state
set state {}
foreach name {valid_r live_r blocked_r same_bank_r older_r dep_r wait_r} {
  set state [concat $state [get_cells -quiet -hierarchical *u_window/${name}*]]
}
if {[llength $state] > 0} {
  report_checks -path_delay max -from $state -to $state -fields {fanout} -digits 1 >> $report
}
