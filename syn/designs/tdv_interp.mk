# =============================================================================
# tdv_interp.mk : interpolator layout over its routed parts
# =============================================================================
# Only the routed layout assembles the interpolator over its parts, as in the
# intake. INTERP_PARTS names a folder with the views of the four routed
# parts, made by syn/part_abstract.sh from their layouts:
#   syn/part_abstract.sh tdv_hb_stage <layout> tdv_hb_stage<s>_block <folder> HB_STAGE=<s>
#   syn/part_abstract.sh tdv_limiter  <layout> tdv_limiter_block     <folder>
# Synthesis and placement of the unit keep the parts inside.
ifneq ($(POST_FINAL_REPORT_TCL),)

PARTS_DIR       = $(INTERP_PARTS)
PART_VIEW_CELLS = tdv_hb_stage1_block tdv_hb_stage2_block tdv_hb_stage3_block tdv_limiter_block

# The three stages are one module laid out once per STAGE value
export SYNTH_BLACKBOXES = tdv_hb_stage tdv_limiter
export PART_CELLS       = u_hb1=tdv_hb_stage1_block \
                          u_hb2=tdv_hb_stage2_block \
                          u_hb3=tdv_hb_stage3_block \
                          u_limiter=tdv_limiter_block
include $(PROJECT_ROOT)/syn/designs/part_assembly.mk

# Four parts in a row above a routing channel
export DIE_AREA  = 0 0 3272.64 1233.12
export CORE_AREA = 20 20 3252.64 1213.12
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/interp_floorplan.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/interp_pins.tcl

endif
