# =============================================================================
# constraint.sdc : 400 MHz engine clock, port delays (ps)
# =============================================================================

set clock_period  2500
set in_max        500
set in_min        50
set out_max       500
set out_min       50

create_clock -name core_clock -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay  -max $in_max  -clock core_clock $data_inputs
set_input_delay  -min $in_min  -clock core_clock $data_inputs
set_output_delay -max $out_max -clock core_clock [all_outputs]
set_output_delay -min $out_min -clock core_clock [all_outputs]
