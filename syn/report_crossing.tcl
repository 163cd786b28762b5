# =============================================================================
# report_crossing.tcl : worst setup path between two instances
# =============================================================================

# Worst setup path from a register of one instance to a register of another.
# Such a path crosses a net of the top itself, whose name has no slash, so the
# search runs through those nets only, worst first, a few paths an endpoint.
# Ports are not an instance here, because the SDC budgets their paths.
proc top_instance {pin} {
  set parts [split [get_full_name $pin] /]
  expr {[llength $parts] > 2 ? [lindex $parts 0] : ""}
}
set top_nets {}
foreach net [get_nets -quiet *] {
  if {[string first / [get_full_name $net]] < 0} { lappend top_nets $net }
}
set search 1000
set crossing {}
if {[llength $top_nets] > 0} {
  set paths [find_timing_paths -path_delay max -sort_by_slack -through $top_nets \
    -group_path_count $search -endpoint_path_count 3 -unique_paths_to_endpoint]
} else {
  set paths {}
}
foreach path_end $paths {
  set from [top_instance [get_property $path_end startpoint]]
  set to [top_instance [get_property $path_end endpoint]]
  if {$from eq "" || $to eq "" || $from eq $to} { continue }
  set through {}
  foreach point [get_property $path_end points] {
    set unit [top_instance [get_property $point pin]]
    if {$unit ne "" && $unit ne [lindex $through end]} { lappend through $unit }
  }
  set crossing [list [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]] $through]
  break
}
set file [open $report a]
puts $file "setup between instances (worst of $search paths through top nets, slack ps):"
if {$crossing eq {}} {
  puts $file "  none"
} else {
  lassign $crossing slack start end through
  puts $file [format "  slack    %.1f" $slack]
  puts $file "  start    $start"
  puts $file "  end      $end"
  puts $file "  through  [join $through { }]"
}
puts $file "end of setup between instances"
close $file
