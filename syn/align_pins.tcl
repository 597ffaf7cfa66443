# =============================================================================
# align_pins.tcl : alignment pin regions
# =============================================================================
# The tap samples enter at the left edge beside the store's x and u pins, and
# the observation stream and the capture settings at the right edge beside
# its y pins. The host read port leaves at the middle of the upper edge, in
# line with the store's read pins, and the replay stream and the capture
# commands take the left edge level with the row above the store. Bounds
# follow syn/align_floorplan.tcl.
set regions [dict create \
  left:760-1080   {i_tap_x i_tap_u i_tap_valid i_tap_bank} \
  right:760-1080  {i_obs_tvalid i_obs_tdata o_obs_tready i_cfg} \
  top:2500-3300   {i_rd_en i_rd_sel i_rd_addr o_rd_data} \
  left:1850-2750  {i_clk i_rst_n i_abort i_capture_start i_replay_start o_busy o_aligning
                   o_capture_done o_result o_replay_valid i_replay_ready o_replay}]

source [file join [file dirname [info script]] part_pins.tcl]
place_unit_pins align $regions
