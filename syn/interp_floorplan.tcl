# =============================================================================
# interp_floorplan.tcl : interpolator parts placed as blocks
# =============================================================================
# The parts stand in one row in data-flow order above a channel, which takes
# the stage outputs on their lower edges across to the inputs on the left
# edge of the next part. Gaps of 40 um between parts carry the wires up to
# those inputs and to the limiter's sample pins on its upper edge.
source [file join [file dirname [info script]] part_floorplan.tcl]

place_parts interp {
  u_hb1     60.06   151.2 R0
  u_hb2     981.12  151.2 R0
  u_hb3     1623.72 151.2 R0
  u_limiter 2190.72 151.2 R0
}
