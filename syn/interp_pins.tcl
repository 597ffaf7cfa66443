# =============================================================================
# interp_pins.tcl : interpolator pin regions
# =============================================================================
# Each port faces the part pins it drives or reads: the sample input the left
# edge of stage 1, the limiter settings the limiter's lower edge, and the
# output sample its upper edge. Bounds follow syn/interp_floorplan.tcl.
set limiter_x 2190.72

set regions [dict create \
  left:180-630                                                     {i_sample i_valid i_marker} \
  bottom:60-300                                                    {i_clk i_rst_n i_enable} \
  bottom:[expr {round($limiter_x + 240)}]-[expr {round($limiter_x + 480)}] {i_lim_clip i_lim_bypass} \
  top:[expr {round($limiter_x + 480)}]-[expr {round($limiter_x + 800)}]    {o_sample o_marker}]

source [file join [file dirname [info script]] part_pins.tcl]
place_unit_pins interp $regions
