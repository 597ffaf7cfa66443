# =============================================================================
# regress_pins.tcl : regression accumulator pin regions
# =============================================================================
# The clock, the reset and the abort, which every part reads, enter at the
# lower edge between the Jacobian part and the control. Every other port
# faces the part pin that it reaches, so the work bank crosses the channels
# straight to the post-inverse, the replay and load ports to the control,
# and the exponents to the bounds part. Bits that reach only a part side
# facing another part, and unused work-bank bits, go to the left edge below
# the post-inverse. Bounds follow syn/regress_floorplan.tcl.
set regions [dict create \
  bottom:810-885 {i_clk i_rst_n i_abort}]

set facing {
  i_start i_problem i_work i_cap_len i_knot_min_count i_knot_min_occupied
  o_busy o_done o_knot_reject o_size o_trained o_col_exp o_rhs_exp
  o_replay_start i_replay_valid o_replay_ready i_replay
  o_load_en o_load_rhs o_load_row o_load_col o_load_data
}

source [file join [file dirname [info script]] part_pins.tcl]
place_unit_pins regress $regions $facing left:160-1780
