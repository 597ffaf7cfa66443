# =============================================================================
# part_cts.tcl : timing repair after the clock tree of a unit over parts
# =============================================================================
# The flow's repair after the clock tree is skipped (SKIP_CTS_REPAIR_TIMING)
# and run here with a larger buffer cap. A unit over parts holds only its
# port buffers and repeaters, and the flow's cap of 20 % of them stopped hold
# repair of the solver after 104 buffers, while its load port alone needs
# about 150 inputs delayed to meet the store's hold time behind the unit's
# clock tree.
repair_timing_helper -max_buffer_percent 100

set result [catch {detailed_placement} message]
if {$result != 0} {
  error "unit clock tree: detailed placement failed: $message"
}
check_placement -verbose
