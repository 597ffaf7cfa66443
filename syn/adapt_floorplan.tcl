# =============================================================================
# adapt_floorplan.tcl : sequencer parts placed as blocks
# =============================================================================
# Each plane exchanges only its update, read and writer signals with the
# control, about 130 of them. The placed plane has its bank inputs on its
# left, lower and upper edges and its working set on the right, lower and
# upper edges. The control therefore stands between the planes in one row,
# 250 um from each, and the Q plane is mirrored, so that only the smaller
# group, part of the working set, lies on the sides facing the control.
# Channels of 151 um lead to the die edges.
source [file join [file dirname [info script]] part_floorplan.tcl]

place_parts adapt {
  u_coef_i  151.2   151.2 R0
  u_control 1301.16 151.2 R0
  u_coef_q  2328.9  151.2 MY
}
