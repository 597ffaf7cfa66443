# =============================================================================
# constraint.sdc : one clock at 512/7 MHz, port delays
# =============================================================================
set clk_period 13.672
set io_max     [expr {$clk_period * 0.3}]
set io_min     0.5

create_clock -name core_clock -period $clk_period [get_ports i_clk]

# The same uncertainty applies to hold. Units are laid out with clock trees
# of their own, so it also stands for the skew between two trees at a join.
set_clock_uncertainty -setup 0.3 [get_clocks core_clock]
set_clock_uncertainty -hold 0.3 [get_clocks core_clock]

# Every input is taken to change no earlier than io_min after the edge, so
# every output must hold that long: its minimum delay is -io_min.
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay  -max $io_max -clock core_clock $inputs
set_input_delay  -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock core_clock [all_outputs]

# The timing models of routed parts carry no transition limit on their pins,
# so in a unit over parts a long wire into a part would be left unbuffered.
# Such units take the library's default limit on every net.
if {[info exists ::env(PART_MAX_TRANSITION)]} {
  set_max_transition $::env(PART_MAX_TRANSITION) [current_design]
}
