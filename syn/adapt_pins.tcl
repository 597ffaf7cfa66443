# =============================================================================
# adapt_pins.tcl : sequencer pin regions
# =============================================================================
# Every port but the clock, the reset and the active bank, which all three
# parts read, faces the part pin that it reaches, so the bank inputs and the
# working coefficients cross the channels straight to the edge. Bits that
# reach only a plane side facing the control, and unused settings bits, go
# to the upper edge between the planes. Bounds follow syn/adapt_floorplan.tcl.
set regions [dict create \
  bottom:1600-1780 {i_clk i_rst_n i_active_bank}]

set facing {
  i_cfg i_coarse_delay i_mode i_cmd_start i_cmd_stop i_cmd_capture
  i_banks i_bank_locked i_switch_done i_switch_timeout i_sw_wr_en i_sw_wr_bank
  o_coef_wr_en o_coef_wr_bank o_coef_wr_index o_coef_wr_data o_switch_req
  o_capture_start i_capture_busy i_capture_aligning i_capture_done
  i_capture_result i_read_active o_abort
  o_regress_start o_problem o_work i_regress_done i_knot_reject i_regress_size
  i_trained i_col_exp i_rhs_exp
  o_solver_start o_solver_size o_sol_idx i_solver_done i_solver_reject i_sol
  o_step o_round_count o_busy o_unchecked o_prev_bank o_phase
  o_evt_capture_done o_evt_capture_reject o_evt_knot_reject o_evt_solver_reject
  o_evt_round_done o_evt_rollback o_evt_adapt_done o_evt_check_failed
  o_evt_timeout
}

source [file join [file dirname [info script]] part_pins.tcl]
place_unit_pins adapt $regions $facing top:1060-2320
