# =============================================================================
# report_timing.tcl : worst setup paths of the synthesized netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(MHJ_NETLIST) 1_2_yosys.sdc
set report $::env(MHJ_REPORT)

# Summary over the flattened netlist: leaf cells, flip-flops (ASAP7 DFF cells),
# macros and area, then flip-flops by the instance at the top of each name
set cells 0
set flops 0
set area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
array set macro_count {}
array set unit_flops {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set name [$master getName]
  if {[$master isBlock]} {
    incr macro_count($name)
  } elseif {[regexp {^(ASYNC_)?DFF} $name]} {
    incr flops
    set unit [lindex [split [$inst getName] /] 0]
    if {$unit eq [$inst getName]} { set unit "(top level)" }
    incr unit_flops($unit)
  }
}
set file [open $report w]
puts $file "instances    $cells"
puts $file "flip-flops   $flops"
set macros 0
foreach m [lsort [array names macro_count]] { incr macros $macro_count($m) }
puts $file "macros       $macros"
foreach m [lsort [array names macro_count]] { puts $file "  $m $macro_count($m)" }
puts $file [format "area         %.0f um2" $area]
puts $file "flip-flops by instance:"
foreach u [lsort [array names unit_flops]] { puts $file [format "  %-40s %8d" $u $unit_flops($u)] }
puts $file "end of flip-flops by instance"
close $file
report_worst_slack -max -digits 1 >> $report
report_tns -digits 1 >> $report

# Count violations only after the reports above have updated timing, because
# the count alone crashes OpenSTA.
set file [open $report a]
puts $file "violations   [sta::endpoint_violation_count max]"
close $file

# Setup slack by the instance at the top of each endpoint's name: worst slack,
# failing and unconstrained endpoints, one line an instance. Ports and pins
# of cells placed in the top itself count as the top level. A slack that is
# not a number stops the report, so no endpoint is left out unseen.
array set unit_worst {}
array set unit_failing {}
array set unit_free {}
foreach pin [sta::endpoints] {
  set slack [get_property $pin slack_max]
  set name [get_full_name $pin]
  set parts [split $name /]
  set unit [expr {[llength $parts] > 2 ? [lindex $parts 0] : "(top level)"}]
  foreach a {unit_failing unit_free} {
    if {![info exists ${a}($unit)]} { set ${a}($unit) 0 }
  }
  if {![string is double -strict $slack]} {
    puts stderr "endpoint $name has no numeric setup slack: $slack"
    exit 1
  }
  if {abs($slack) > 1e20} {
    incr unit_free($unit)
    continue
  }
  if {![info exists unit_worst($unit)] || $slack < $unit_worst($unit)} {
    set unit_worst($unit) $slack
  }
  if {$slack < 0.0} { incr unit_failing($unit) }
}
set file [open $report a]
puts $file "setup by instance (worst slack ps, failing, unconstrained):"
foreach u [lsort [array names unit_failing]] {
  set worst [expr {[info exists unit_worst($u)] ? [format %.1f $unit_worst($u)] : "none"}]
  puts $file [format "  %-40s %12s %8d %8d" $u $worst $unit_failing($u) $unit_free($u)]
}
puts $file "end of setup by instance"
close $file

# Worst setup path between two instances
source $::env(MHJ_SYN_DIR)/report_crossing.tcl

# Ten worst endpoints, then each path in full. Setup is worst at WC.
report_checks -path_delay max -group_path_count 10 \
  -endpoint_path_count 1 -format end >> $report
report_checks -path_delay max -group_path_count 10 \
  -endpoint_path_count 1 -fields {fanout} -digits 1 >> $report

# Combinational paths from input to output ports
report_checks -path_delay max -from [all_inputs] -to [all_outputs] \
  -group_path_count 5 -fields {fanout} -digits 1 >> $report

# Hash table dispatch window, entry state back to entry state. The search by
# name takes over ten minutes on a large netlist, so it runs on that unit only.
if {$::env(DESIGN_NAME) ne "mhj_hash_table"} { exit }
set state {}
foreach name {valid_r live_r blocked_r same_bank_r older_r dep_r wait_r} {
  set state [concat $state [get_cells -quiet -hierarchical *u_window/${name}*]]
}
if {[llength $state] > 0} {
  report_checks -path_delay max -from $state -to $state -fields {fanout} -digits 1 >> $report
}
