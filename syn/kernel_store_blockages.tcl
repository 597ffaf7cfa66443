# =============================================================================
# kernel_store_blockages.tcl : placement blockages over the kernel macros
# =============================================================================

# One blockage covers each pair of adjacent macros of the kernel store array
# and reaches 4 um past them. The power grid keeps its rails 2 um away from a
# macro, so a row within that distance would lose a rail. The blockages are
# added after macro placement, whose area check would count them twice.
set block [ord::get_db_block]
set margin [expr {round(4.0 * [$block getDbUnitsPerMicron])}]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  if {![regexp {g_bank\\?\[([0-9]+)\\?\]} [$inst getName] -> bank]} {
    error "kernel store blockages: macro [$inst getName] is not a kernel bank"
  }
  set pair [expr {$bank / 2}]
  lappend boxes($pair) [$inst getBBox]
}

foreach pair [lsort -integer [array names boxes]] {
  set x_min [tcl::mathfunc::min {*}[lmap box $boxes($pair) {$box xMin}]]
  set y_min [tcl::mathfunc::min {*}[lmap box $boxes($pair) {$box yMin}]]
  set x_max [tcl::mathfunc::max {*}[lmap box $boxes($pair) {$box xMax}]]
  set y_max [tcl::mathfunc::max {*}[lmap box $boxes($pair) {$box yMax}]]
  odb::dbBlockage_create $block [expr {$x_min - $margin}] [expr {$y_min - $margin}] \
    [expr {$x_max + $margin}] [expr {$y_max + $margin}]
}
