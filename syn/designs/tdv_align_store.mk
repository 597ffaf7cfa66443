# =============================================================================
# tdv_align_store.mk : capture store floorplan settings
# =============================================================================
# Die fitted to two facing rows of seven macro slots around one channel
export DIE_AREA  = 0 0 5537 1502
export CORE_AREA = 20 20 5517 1482
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/align_store_floorplan.tcl
export POST_MACRO_PLACE_TCL = $(PROJECT_ROOT)/syn/align_store_blockages.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/align_store_pins.tcl

# The channel ends carry every pin, on two layers
export IO_PLACER_H = Metal3 Metal5

# The die above sets the core, so no utilization is given
export CORE_UTILIZATION =

# The macros' data and address pins ask about 1 ns of hold at the slow
# corner, and their hold slack fell by about 0.6 ns between the repair after
# global route and the routed report. The repair therefore aims 0.9 ns above
# hold, so that the routed figure keeps about 0.3 ns.
export HOLD_SLACK_MARGIN = 0.9
