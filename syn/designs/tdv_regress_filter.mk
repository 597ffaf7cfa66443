# =============================================================================
# tdv_regress_filter.mk : column filter floorplan settings
# =============================================================================
# Die fitted to a row of the three lag-store macros above a logic channel of
# about 38 % utilization. The upper edges lie 1.5 um above a multiple of
# 6.9 um, as in the kernel store array.
export DIE_AREA  = 0 0 2152 734.6
export CORE_AREA = 20 20 2132 714.6

export REGRESS_MACRO_COLUMNS = 20.16 723.84 1427.52
export REGRESS_MACRO_ROW     = 575.23

export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/regress_macro_row.tcl
export POST_MACRO_PLACE_TCL = $(PROJECT_ROOT)/syn/regress_macro_blockage.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/regress_macro_pins.tcl

# Spread out for detailed route, as for the DPD gain part of the same mix of
# multipliers and selects
export PLACE_DENSITY = 0.5

# The die above sets the core, so no utilization is given
export CORE_UTILIZATION =

# Hold repair takes 0.8 ns of uncertainty in place of the clock's 0.3 ns at the macro inputs only
# (syn/hold_repair.tcl). In the kernel store and intake slice layouts, hold on
# those pins fell by about 0.6 ns from the repair after global route to the
# final report, and the macros ask about 1 ns of hold at the slow corner.
export MACRO_HOLD_MARGIN = 0.8
