# =============================================================================
# tdv_adapt.mk : sequencer layout over its routed parts
# =============================================================================
# Only the routed layout assembles the sequencer over its parts, as in the
# solver. ADAPT_PARTS names a folder with the views of the two routed parts,
# the control and one coefficient plane, made from their layouts by
#   syn/part_abstract.sh tdv_adapt_<part> <layout> tdv_adapt_<part>_block <folder>
# Synthesis and placement of the unit keep the parts inside.
ifneq ($(POST_FINAL_REPORT_TCL),)

PARTS_DIR       = $(ADAPT_PARTS)
PART_VIEW_CELLS = tdv_adapt_control_block tdv_adapt_coef_block
export SYNTH_BLACKBOXES = tdv_adapt_control tdv_adapt_coef
export PART_CELLS       = u_control=tdv_adapt_control_block \
                          u_coef_i=tdv_adapt_coef_block \
                          u_coef_q=tdv_adapt_coef_block
include $(PROJECT_ROOT)/syn/designs/part_assembly.mk

# Control between the two planes in one row, channels on every side for the
# planes' pins
export DIE_AREA  = 0 0 3380.16 1202.4
export CORE_AREA = 20 20 3360.16 1182.4
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/adapt_floorplan.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/adapt_pins.tcl

endif
