# =============================================================================
# constraint.sdc : 400 MHz engine clock, port delays (ps)
# =============================================================================

# The flow reads the period for ABC's delay target from a variable of this name
set clk_period    2500
set in_max        500
set in_min        50
set out_max       500
set out_min       -50

create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port delays count from the clock pin of one of the design's own flip-flops,
# because in the whole engine every unit port is driven and sampled by
# flip-flops on the same tree. From the ideal edge, the minimum delay would sit
# a full tree latency (about 140 ps slow, 70 ps fast) ahead of the flip-flops
# and hold repair would pad every input path.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
set reference {}
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [get_pins [lindex [lsort $clock_pins] 0]]]
}

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay  -max $in_max  -clock core_clock {*}$reference $data_inputs
set_input_delay  -min $in_min  -clock core_clock {*}$reference $data_inputs
set_output_delay -max $out_max -clock core_clock {*}$reference [all_outputs]
set_output_delay -min $out_min -clock core_clock {*}$reference [all_outputs]

# Hold at a unit boundary. An input is taken to change no earlier than in_min
# after the reference edge, so every output must hold until in_min plus the
# uncertainty. The minimum output delay is therefore the negative of in_min,
# and the two checks of a path between two units laid out apart add up.
