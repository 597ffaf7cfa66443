# =============================================================================
# align_floorplan.tcl : alignment parts placed as blocks
# =============================================================================
# The store spans the lower edge, its x and u pins at its left end and its y
# pins at its right end. The row above it runs from the product part and the
# read control over the x and u pins to the Farrow part over the y pins, with
# the sequence, the correlator feed and the solve between them. The lanes
# stand in the upper row on either side of the peak part, which lies above
# the feed. Lanes 4 to 7 are mirrored so that their sums face the peak.
source [file join [file dirname [info script]] part_floorplan.tcl]

place_parts align {
  u_store                      120.12   151.2   R0
  u_stream.u_error             120.12   1814.4  R0
  u_stream.u_ctrl              1220.10  1814.4  R0
  u_sequence                   2163.84  1814.4  R0
  u_corr.u_feed                2736.72  1814.4  R0
  u_solve                      3242.40  1814.4  R0
  u_stream.u_farrow            4455.36  1814.4  R0
  {u_corr.g_lane\[0\].u_lane}  273.00   3024.0  R0
  {u_corr.g_lane\[1\].u_lane}  846.30   3024.0  R0
  {u_corr.g_lane\[2\].u_lane}  1419.60  3024.0  R0
  {u_corr.g_lane\[3\].u_lane}  1992.90  3024.0  R0
  u_corr.u_peak                2566.20  3024.0  R0
  {u_corr.g_lane\[4\].u_lane}  3262.14  3024.0  MY
  {u_corr.g_lane\[5\].u_lane}  3835.44  3024.0  MY
  {u_corr.g_lane\[6\].u_lane}  4408.74  3024.0  MY
  {u_corr.g_lane\[7\].u_lane}  4982.04  3024.0  MY
}
