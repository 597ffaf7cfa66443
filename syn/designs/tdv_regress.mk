# =============================================================================
# tdv_regress.mk : regression accumulator layout over its routed parts
# =============================================================================
# Only the routed layout assembles the accumulator over its parts, as in the
# solver. REGRESS_PARTS names a folder with the views of the six routed
# parts, made from their layouts by
#   syn/part_abstract.sh tdv_regress_<part> <layout> tdv_regress_<part>_block <folder>
# Synthesis and placement of the unit keep the parts inside.
ifneq ($(POST_FINAL_REPORT_TCL),)

PARTS_DIR       = $(REGRESS_PARTS)
PART_VIEW_CELLS = tdv_regress_control_block \
                  tdv_regress_post_block \
                  tdv_regress_bounds_block \
                  tdv_regress_jacobian_block \
                  tdv_regress_filter_block \
                  tdv_regress_lane_block

# The two accumulation lanes are one module laid out once
export SYNTH_BLACKBOXES = tdv_regress_control \
                          tdv_regress_post \
                          tdv_regress_bounds \
                          tdv_regress_jacobian \
                          tdv_regress_filter \
                          tdv_regress_lane
export PART_CELLS       = u_control=tdv_regress_control_block \
                          u_post=tdv_regress_post_block \
                          u_bounds=tdv_regress_bounds_block \
                          u_jacobian=tdv_regress_jacobian_block \
                          u_filter=tdv_regress_filter_block \
                          g_lane[0].u_lane=tdv_regress_lane_block \
                          g_lane[1].u_lane=tdv_regress_lane_block
include $(PROJECT_ROOT)/syn/designs/part_assembly.mk

# Two columns of parts with channels below the lanes and the filter
export DIE_AREA  = 0 0 4023.6 3334.2
export CORE_AREA = 20 20 4003.6 3314.2
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/regress_floorplan.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/regress_pins.tcl

endif
