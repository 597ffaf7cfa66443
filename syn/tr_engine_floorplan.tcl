# =============================================================================
# tr_engine_floorplan.tcl : TR pass engine parts placed as blocks
# =============================================================================
# Lane j stands under (j < 8) or over (j >= 8) the span of kernel bank j's
# output pins on the store's lower or upper edge, centred on it, so its
# kernel wires run straight across one channel. The store's abstract blocks
# every routing layer of the unit, and the sweep feeds and reads every lane,
# so the sweep stands at the left end of the store, centred on its height,
# with the peak search to its left. Lane columns follow the output spans of
# syn/kernel_store_pins.tcl.
source [file join [file dirname [info script]] part_floorplan.tcl]

set lane_columns {3147.48 3992.10 4838.40 5601.96 6651.96 7415.10 8261.40 9106.44}
set lane_rows    {151.2 2721.6}
set bank_columns 8

set placements {
  u_peak         151.2   907.2  R0
  u_sweep        2069.76 1360.8 R0
  u_kernel_store 2993.34 907.2  R0
}

# Generate loop names reach the database escaped or not, depending on the
# netlist reader, so each lane is found by its index.
foreach inst [[ord::get_db_block] getInsts] {
  if {![regexp {^g_slot\\?\[([0-9]+)\\?\]\.u_slot$} [$inst getName] -> lane]} {
    continue
  }
  set column [lindex $lane_columns [expr {$lane % $bank_columns}]]
  set row    [lindex $lane_rows [expr {$lane / $bank_columns}]]
  lappend placements [$inst getName] $column $row R0
}

place_parts tr_engine $placements
