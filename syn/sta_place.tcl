# =============================================================================
# sta_place.tcl : setup timing after placement, estimated parasitics
# =============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_place.odb 3_place.sdc

estimate_parasitics -placement

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# Setup is checked at both corners, and the slow one sets the worst slack.
puts "design cells [llength [get_cells -hierarchical *]]"
report_design_area
report_worst_slack -max -digits 3
report_tns -digits 3
report_checks -path_delay max -group_path_count 20 -format end -digits 3
report_checks -path_delay max -fields {fanout slew cap} -digits 3
