# =============================================================================
# part_floorplan.tcl : part blocks of a unit placed by hand
# =============================================================================
# The caller gives a flat list of instance, x, y and orientation. Origins lie
# on the Metal2 and Metal4 track pitch (0.42 um) in x, and in y on both the
# Metal3 pitch (0.48 um) and the power stripe pitch (75.6 um), that is on
# multiples of 151.2 um, so that the unit's TopMetal2 stripes fall on those
# of every part. A y off the Metal3 pitch is moved onto it by the placer and
# fails the stripe check. Only the mirror about the vertical axis keeps the
# stripes, so no part is turned.
proc place_parts {unit placements} {
  set block [ord::get_db_block]
  set placed 0
  foreach {name x y orientation} $placements {
    set inst [$block findInst $name]
    if {$inst eq "NULL" || [[$inst getMaster] getType] ne "BLOCK"} {
      error "$unit floorplan: no part block $name"
    }
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    incr placed
  }

  set blocks 0
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] getType] eq "BLOCK"} {
      incr blocks
    }
  }
  if {$blocks != $placed} {
    error "$unit floorplan: $placed of $blocks blocks placed"
  }
}
