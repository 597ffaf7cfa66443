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

# Hold repair takes 0.8 ns of uncertainty in place of the clock's 0.3 ns at the macro inputs only
# (syn/hold_repair.tcl). In the kernel store and intake slice layouts, hold on
# those pins fell by about 0.6 ns from the repair after global route to the
# final report, and the macros ask about 1 ns of hold at the slow corner.
export MACRO_HOLD_MARGIN = 0.8
