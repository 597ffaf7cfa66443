# =============================================================================
# dpd_pins.tcl : predistorter pin regions
# =============================================================================
# The input sample enters on the lower edge below the first tap group, and
# both banks leave on the upper edge above the bank part. The clock, the
# reset and the enable, which every part reads, enter on the lower edge at
# the channel between the input filter and the gain. Every other port faces
# the part pin that it reaches, and bits that reach only a side hidden by
# another part go to the upper edge above the input filter. Bounds follow
# syn/dpd_floorplan.tcl.
set regions [dict create \
  bottom:200-700   {i_sample} \
  top:2300-4680    {o_banks} \
  bottom:2240-2460 {i_clk i_rst_n i_enable}]

set facing {
  i_marker i_mode
  i_coef_wr_en i_coef_wr_bank i_coef_wr_index i_coef_wr_data
  i_coef_rd_en i_coef_rd_bank i_coef_rd_index o_coef_rd_data
  i_switch_req i_switch_timeout o_switch_pending o_switch_done o_switch_timeout
  o_active_bank o_bank_locked o_active_mode
  o_tap_x o_tap_u o_tap_valid o_tap_marker o_tap_bank
  o_sample o_marker
}

source [file join [file dirname [info script]] part_pins.tcl]
place_unit_pins dpd $regions $facing top:200-1600
