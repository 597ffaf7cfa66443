# =============================================================================
# solver_floorplan.tcl : solver parts placed as blocks
# =============================================================================
# The control, the multiply-accumulate and the reciprocal stand in the lower
# row in the order of the pivot loop, with the control's busiest edge (the
# multiplier operands and the store read data) facing the multiplier. The
# store sits above the control and the Tikhonov preparation above the
# reciprocal, mirrored so that its outputs face the store gap and the channel
# down to the control.
source [file join [file dirname [info script]] part_floorplan.tcl]

place_parts solver {
  u_ctrl  120.12  151.2  R0
  u_mac   1403.22 151.2  R0
  u_recip 2262.12 151.2  R0
  u_store 120.12  1512.0 R0
  u_prep  1882.02 1512.0 MY
}
