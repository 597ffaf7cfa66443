# =============================================================================
# tdv_intake_store_slice.mk : store slice floorplan settings
# =============================================================================
# Die fitted to one column of the twelve macros with a 280 um corridor on its
# left, which holds the logic that joins banks and the vertical wires. The
# column ends at the right edge of the core, since a strip of rows beside it
# would have no TopMetal1 stripe to join. The width is a multiple of the
# Metal2 pitch, so that the four blocks keep the tracks of the intake.
export DIE_AREA  = 0 0 1105.44 5138
export CORE_AREA = 20 20 1085.44 5118
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/intake_floorplan.tcl
export POST_MACRO_PLACE_TCL = $(PROJECT_ROOT)/syn/intake_blockages.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/intake_pins.tcl
export IO_PLACER_V = Metal2 Metal4

# The die above sets the core, so no utilization is given
export CORE_UTILIZATION =
export PLACE_DENSITY    = 0.5

# Signal routes may use TopMetal1 to cross the macros. Metal2 to Metal4 are
# blocked over them and Metal5 runs horizontally, so without it a wire to a
# channel could only enter at the corridor end, and a net between channels
# had no way over a macro. Global route then kept an overflow over the
# macros that its extra iterations did not clear.
export MAX_ROUTING_LAYER = TopMetal1

# The slice is the block of the intake layout, so its own layout takes the
# block grid as well
export PDN_AS_BLOCK = 1

# Hold repair takes 0.8 ns of uncertainty in place of the clock's 0.3 ns at the macro inputs only
# (syn/hold_repair.tcl). In the kernel store and intake slice layouts, hold on
# those pins fell by about 0.6 ns from the repair after global route to the
# final report, and the macros ask about 1 ns of hold at the slow corner.
export MACRO_HOLD_MARGIN = 0.8
