# =============================================================================
# tdv_solver.mk : solver layout over its routed parts
# =============================================================================
# Only the routed layout assembles the solver over its parts, as in the
# intake. SOLVER_PARTS names a folder with the views of the five routed
# parts, made from their layouts by
#   syn/part_abstract.sh tdv_solver_<part> <layout> tdv_solver_<part>_block <folder>
# Synthesis and placement of the unit keep the parts inside.
ifneq ($(POST_FINAL_REPORT_TCL),)

PARTS_DIR       = $(SOLVER_PARTS)
PART_VIEW_CELLS = tdv_solver_ctrl_block \
                  tdv_solver_store_block \
                  tdv_solver_prep_block \
                  tdv_solver_mac_block \
                  tdv_solver_recip_block
export SYNTH_BLACKBOXES = tdv_solver_ctrl \
                          tdv_solver_store \
                          tdv_solver_prep \
                          tdv_solver_mac \
                          tdv_solver_recip
export PART_CELLS       = u_ctrl=tdv_solver_ctrl_block \
                          u_store=tdv_solver_store_block \
                          u_prep=tdv_solver_prep_block \
                          u_mac=tdv_solver_mac_block \
                          u_recip=tdv_solver_recip_block
include $(PROJECT_ROOT)/syn/designs/part_assembly.mk

# Two rows of parts with routing channels below, between and beside them
export DIE_AREA  = 0 0 3215.52 2604
export CORE_AREA = 20 20 3195.52 2584
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/solver_floorplan.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/solver_pins.tcl

endif
