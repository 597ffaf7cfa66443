# =============================================================================
# regress_floorplan.tcl : regression accumulator parts placed as blocks
# =============================================================================
# The two lanes and the column filter have every pin on their lower edge, so
# they stand in one column with a channel below each: lane 0 above the lower
# die channel, lane 1 above lane 0, and the filter above lane 1. The control
# sits at the lower right of the other column, beside the lanes' record and
# load pins, with the post-inverse in the upper left corner, where its large
# work-bank inputs on the upper and left edges face the die edges. The bounds
# part stands between them, mirrored so that its knot outputs face the
# channel up to the filter, and the Jacobian part takes the lower left corner.
# The placer moves the mirrored bounds part from x = 712.32 to 712.69 um,
# which puts its pins back on the tracks, because its width is not a
# multiple of the track pitch.
source [file join [file dirname [info script]] part_floorplan.tcl]

place_parts regress {
  u_post                 151.2   1814.4 R0
  u_bounds               712.32  907.2  MY
  u_control              896.28  151.2  R0
  u_jacobian             151.2   151.2  R0
  {g_lane\[0\].u_lane}   1720.32 302.4  R0
  {g_lane\[1\].u_lane}   1720.32 1209.6 R0
  u_filter               1720.32 2116.8 R0
}
