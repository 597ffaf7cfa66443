# =============================================================================
# kernel_store_floorplan.tcl : kernel store macro array
# =============================================================================

# -----------------------------------------------------------------------------
# Array
# -----------------------------------------------------------------------------
# Bank j sits in row j/4 and column j%4, every macro in R0 with its pins on the
# lower edge. The logic of a row lies in the channel below it, and a corridor
# between columns 1 and 2 joins the channels. The upper edges lie 1.5 um above
# a multiple of 6.9 um, an alignment at which columns of these macros have
# routed in this flow.
set columns {20.16 805.44 1689.60 2474.88}
set rows    {113.10 810.00 1506.90 2203.80}
set bank_columns 4

set block [ord::get_db_block]

set placed 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  if {![regexp {g_bank\\?\[([0-9]+)\\?\]} [$inst getName] -> bank]} {
    error "kernel store floorplan: macro [$inst getName] is not a kernel bank"
  }
  set row [expr {$bank / $bank_columns}]
  set column [expr {$bank % $bank_columns}]
  place_macro -macro_name [$inst getName] \
    -location [list [lindex $columns $column] [lindex $rows $row]] -orientation R0
  incr placed
}
if {$placed != [llength $columns] * [llength $rows]} {
  error "kernel store floorplan: $placed macros placed"
}
