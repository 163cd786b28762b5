# =============================================================================
# report_corners.tcl : routed design slack by corner, nets, cells
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Cells and area, fill and tap cells left out
set cells 0
set area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} { continue }
  if {[string match TAPCELL* [$master getName]] || [string match FILLER* [$master getName]]} { continue }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells              $cells"
puts $report [format "area               %.1f um2" $area]

# Signal nets with two or more terminals and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[$net getITermCount] + [$net getBTermCount] < 2} { continue }
  set wire [$net getWire]
  if {$wire eq "NULL" || $wire eq ""} { incr unrouted }
}
puts $report "unrouted nets      $unrouted"

# Worst slack and failing endpoints at each corner. A corner without a timed
# path leaves its line out, so the check fails on it.
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $min_max -scenes $corner \
                    -group_path_count 1 -endpoint_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} { set worst $slack }
    }
    if {$worst eq ""} { continue }
    set failing [llength [find_timing_paths -path_delay $min_max -scenes $corner \
      -slack_max 0.0 -group_path_count 1000000 -endpoint_path_count 1]]
    puts $report [format "%-6s %-5s slack %10.1f ps  failing %d" $corner $check $worst $failing]
  }
}
puts $report "end of corners"
close $report
