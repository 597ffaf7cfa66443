# =============================================================================
# kernel_store_pins.tcl : kernel store pin regions
# =============================================================================

# -----------------------------------------------------------------------------
# Sweep outputs
# -----------------------------------------------------------------------------
# The 32 bits of lane j leave at the die edge beside the channel of bank j,
# on the left for columns 0 and 1 and on the right for columns 2 and 3. The
# port packs lane 0 into its top bits. Channel bounds follow the rows of
# syn/kernel_store_floorplan.tcl.
set channels {{26 109} {744 806} {1441 1503} {2138 2200}}
set lanes 16
set lane_bits 32
set bank_columns 4

for {set lane 0} {$lane < $lanes} {incr lane} {
  set names {}
  for {set bit 0} {$bit < $lane_bits} {incr bit} {
    lappend names "o_rd_kernel\[[expr {($lanes - 1 - $lane) * $lane_bits + $bit}]\]"
  }
  lassign [lindex $channels [expr {$lane / $bank_columns}]] low high
  set edge [expr {$lane % $bank_columns < 2 ? "left" : "right"}]
  set_io_pin_constraint -pin_names $names -region $edge:$low-$high
}

# -----------------------------------------------------------------------------
# Other ports
# -----------------------------------------------------------------------------
# The lower edge faces the bottom channel over its whole width.
set names {}
foreach term [[ord::get_db_block] getBTerms] {
  if {[$term getSigType] in {POWER GROUND}} {
    continue
  }
  if {![string match {o_rd_kernel*} [$term getName]]} {
    lappend names [$term getName]
  }
}
set_io_pin_constraint -pin_names $names -region bottom:*
