# =============================================================================
# tdv_solver.mk : solver layout over its routed parts
# =============================================================================
# Only the routed layout assembles the solver over its parts, as in the
# intake. SOLVER_PARTS names a folder with the views of the five routed
# parts, made from their layouts by
#   syn/part_abstract.sh tdv_solver_<part> <layout> tdv_solver_<part>_block <folder>
# Synthesis and placement of the unit keep the parts inside.
ifneq ($(POST_FINAL_REPORT_TCL),)

ifeq ($(SOLVER_PARTS),)
$(error tdv_solver: SOLVER_PARTS must name the folder of the part views)
endif

SOLVER_CELLS = tdv_solver_ctrl_block \
               tdv_solver_store_block \
               tdv_solver_prep_block \
               tdv_solver_mac_block \
               tdv_solver_recip_block

export ADDITIONAL_LEFS      += $(foreach c,$(SOLVER_CELLS),$(SOLVER_PARTS)/$(c).lef)
export ADDITIONAL_GDS       += $(foreach c,$(SOLVER_CELLS),$(SOLVER_PARTS)/$(c).gds)
export ADDITIONAL_SLOW_LIBS += $(foreach c,$(SOLVER_CELLS),$(SOLVER_PARTS)/$(c)_slow.lib)
export ADDITIONAL_FAST_LIBS += $(foreach c,$(SOLVER_CELLS),$(SOLVER_PARTS)/$(c)_fast.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach c,$(SOLVER_CELLS),$(SOLVER_PARTS)/$(c)_typ.lib)

# Each part instance is given the cell of its own layout after elaboration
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
export SYNTH_CANONICALIZE_TCL = $(PROJECT_ROOT)/syn/part_blackbox.tcl

# The parts keep their own rings and stripes. The unit's TopMetal2 stripes
# are drawn over theirs and land on their TopMetal1 pins, and the check after
# the power grid makes sure that each one lies on a part stripe of its net.
export POST_PDN_TCL = $(PROJECT_ROOT)/syn/part_power.tcl

# Two rows of parts with routing channels below, between and beside them
export DIE_AREA  = 0 0 3215.52 2604
export CORE_AREA = 20 20 3195.52 2584
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/solver_floorplan.tcl
export POST_MACRO_PLACE_TCL = $(PROJECT_ROOT)/syn/part_blockages.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/solver_pins.tcl
export IO_PLACER_V = Metal2 Metal4

# The parts are placed by hand, and their blockages keep cells off the edges
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION =

# Global placement counts the routing over the parts as overflow and spent
# 20 minutes inflating a few hundred cells, so it is not routability driven,
# as in the intake. Global route measures the real congestion.
export GPL_ROUTABILITY_DRIVEN = 0

# Hold repair at the ports needs more buffers than the flow allows a netlist
# this small (syn/part_cts.tcl)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(PROJECT_ROOT)/syn/part_cts.tcl

endif
