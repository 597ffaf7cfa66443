# =============================================================================
# adapt_floorplan.tcl : sequencer parts placed as blocks
# =============================================================================
# The working coefficients leave the coefficient part mostly on its lower
# edge, and the control reads them on its upper and right edges, so the
# control stands below the left end of the coefficient part across a 250 um
# channel. The coefficient part's other pins, the bank inputs above all, face
# channels of 151 um to the left, right and upper die edges.
source [file join [file dirname [info script]] part_floorplan.tcl]

place_parts adapt {
  u_control 151.2 151.2 R0
  u_coef    151.2 1058.4 R0
}
