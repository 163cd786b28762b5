# =============================================================================
# cts_repair.tcl : timing repair after clock tree with a larger buffer budget
# =============================================================================

# Hold repair of input paths needs more delay cells than one call of the
# resizer may add (at most as many as the design has cells), so the repair is
# called again while hold still fails, up to four times.
proc repair_timing_helper { args } {
  set additional_args {}
  append_env_var additional_args SETUP_SLACK_MARGIN -setup_margin 1
  append_env_var additional_args HOLD_SLACK_MARGIN -hold_margin 1
  append_env_var additional_args TNS_END_PERCENT -repair_tns 1
  lappend additional_args {*}$args -max_buffer_percent 100 -verbose
  for {set pass 1} {$pass <= 4} {incr pass} {
    if {[catch { log_cmd repair_timing {*}$additional_args } message]} {
      puts "repair pass $pass stopped: $message"
    }
    if {[sta::endpoint_violation_count min] == 0} { break }
  }
}
