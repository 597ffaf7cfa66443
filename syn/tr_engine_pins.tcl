# =============================================================================
# tr_engine_pins.tcl : TR pass engine pin regions
# =============================================================================
# Every port but the clock and the reset faces the part pin that it reaches:
# the kernel register ports the channel between lanes 3 and 4 below the
# store, the symbol store port and the step control the edges above and
# below the sweep, and the peak outputs the edges around the peak search.
# Sweep bits on the sides that face the peak or the store go to the upper
# edge over the sweep and the right half of the peak. Bounds follow
# syn/tr_engine_floorplan.tcl.
set regions [dict create \
  left:1500-1900 {i_clk i_rst_n}]

set facing {
  i_fetch i_pass_start i_size i_kernel_base i_peak_index i_step_i i_step_q
  o_fetch_valid o_fetch_sample o_peak_valid o_peak_power o_peak_index
  o_peak_sample o_busy
  o_tr_rd_en o_tr_rd_pair i_tr_rd_data o_tr_wr_en o_tr_wr_pair o_tr_wr_data
  i_kern_wr_en i_kern_wr_addr i_kern_wr_data o_kern_wr_ready
  o_kern_queue_empty
  i_kern_rd_en i_kern_rd_addr o_kern_rd_valid o_kern_rd_data
}

source [file join [file dirname [info script]] part_pins.tcl]
place_unit_pins tr_engine $regions $facing top:1000-2900
