# =============================================================================
# dpd_floorplan.tcl : predistorter parts placed as blocks
# =============================================================================
# The data flows from left to right: the input filter's four tap groups, the
# gain, the output filter's four groups. Each filter's groups stand two by
# two, the right column mirrored so that the pair outputs of all four face
# the channel between the columns. The filter's sum sits in that channel,
# across the channel between the rows, so that every group reaches it within
# about one group width, and its result leaves along the row channel to the
# part that registers it: the gain for the input filter and the sideband
# part above the output filter. The bank stands above the gain, between the
# two filters whose taps it drives, and the switch above the input filter.
source [file join [file dirname [info script]] part_floorplan.tcl]

# The database escapes the brackets of the flattened generate paths, and the
# braces keep those backslashes through the list.
place_parts dpd {
  {u_fir_in.g_group\[0\].u_group}  151.2   151.2  R0
  {u_fir_in.g_group\[1\].u_group}  151.2   1209.6 R0
  {u_fir_in.g_group\[2\].u_group}  1362.48 1209.6 MY
  {u_fir_in.g_group\[3\].u_group}  1362.48 151.2  MY
  u_fir_in.u_sum                   1059.66 907.2  R0
  u_gain                           2473.8  151.2  R0
  u_bank                           2566.2  1663.2 R0
  {u_fir_out.g_group\[0\].u_group} 4023.18 151.2  R0
  {u_fir_out.g_group\[1\].u_group} 4023.18 1209.6 R0
  {u_fir_out.g_group\[2\].u_group} 5241.6  1209.6 MY
  {u_fir_out.g_group\[3\].u_group} 5241.6  151.2  MY
  u_fir_out.u_sum                  4942.14 907.2  R0
  u_side                           4802.28 2268.0 R0
  u_switch                         1780.38 2268.0 R0
}
