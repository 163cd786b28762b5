# =============================================================================
# cts_repair.tcl : timing repair after clock tree with a larger buffer budget
# =============================================================================

# Hold repair of input paths needs more buffers than the default budget of
# the resizer, so the flow's repair step is run with the budget raised.
proc repair_timing_helper { args } {
  set additional_args {}
  append_env_var additional_args SETUP_SLACK_MARGIN -setup_margin 1
  append_env_var additional_args HOLD_SLACK_MARGIN -hold_margin 1
  append_env_var additional_args TNS_END_PERCENT -repair_tns 1
  lappend additional_args {*}$args -max_buffer_percent 100 -verbose
  log_cmd repair_timing {*}$additional_args
}
