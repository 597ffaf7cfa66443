# =============================================================================
# tdv_tr_kernel_store.mk : kernel store floorplan settings
# =============================================================================
# Die fitted to a hand-placed array of the 16 macros in two rows of eight
export DIE_AREA  = 0 0 6786 1543
export CORE_AREA = 20 20 6766 1523
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/kernel_store_floorplan.tcl
export POST_MACRO_PLACE_TCL = $(PROJECT_ROOT)/syn/kernel_store_blockages.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/kernel_store_pins.tcl

# The die above sets the core, so no utilization is given
export CORE_UTILIZATION =

# Signal routes may use TopMetal1 to cross the macros. Metal2 to Metal4 are
# blocked over them and Metal5 runs horizontally, so without it every net
# between the two channels had to take a corridor, and global route kept an
# overflow at the corridors and over the central macros.
export MAX_ROUTING_LAYER = TopMetal1

# Hold repair takes 0.8 ns of uncertainty in place of the clock's 0.3 ns at the macro inputs only
# (syn/hold_repair.tcl). In the kernel store and intake slice layouts, hold on
# those pins fell by about 0.6 ns from the repair after global route to the
# final report, and the macros ask about 1 ns of hold at the slow corner.
export MACRO_HOLD_MARGIN = 0.8
