# =============================================================================
# tdv_adapt.mk : sequencer layout over its routed parts
# =============================================================================
# Only the routed layout assembles the sequencer over its parts, as in the
# solver. ADAPT_PARTS names a folder with the views of the two routed parts,
# made from their layouts by
#   syn/part_abstract.sh tdv_adapt_<part> <layout> tdv_adapt_<part>_block <folder>
# Synthesis and placement of the unit keep the parts inside.
ifneq ($(POST_FINAL_REPORT_TCL),)

ifeq ($(ADAPT_PARTS),)
$(error tdv_adapt: ADAPT_PARTS must name the folder of the part views)
endif

ADAPT_CELLS = tdv_adapt_control_block tdv_adapt_coef_block

export ADDITIONAL_LEFS      += $(foreach c,$(ADAPT_CELLS),$(ADAPT_PARTS)/$(c).lef)
export ADDITIONAL_GDS       += $(foreach c,$(ADAPT_CELLS),$(ADAPT_PARTS)/$(c).gds)
export ADDITIONAL_SLOW_LIBS += $(foreach c,$(ADAPT_CELLS),$(ADAPT_PARTS)/$(c)_slow.lib)
export ADDITIONAL_FAST_LIBS += $(foreach c,$(ADAPT_CELLS),$(ADAPT_PARTS)/$(c)_fast.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach c,$(ADAPT_CELLS),$(ADAPT_PARTS)/$(c)_typ.lib)

# Each part instance is given the cell of its own layout after elaboration
export SYNTH_BLACKBOXES = tdv_adapt_control tdv_adapt_coef
export PART_CELLS       = u_control=tdv_adapt_control_block \
                          u_coef=tdv_adapt_coef_block
export SYNTH_CANONICALIZE_TCL = $(PROJECT_ROOT)/syn/part_blackbox.tcl

# The parts keep their own rings and stripes. The unit's TopMetal2 stripes
# are drawn over theirs and land on their TopMetal1 pins, and the check after
# the power grid makes sure that each one lies on a part stripe of its net.
export POST_PDN_TCL = $(PROJECT_ROOT)/syn/part_power.tcl

# Coefficient part above the control, channels on every side for its pins
export DIE_AREA  = 0 0 1902.6 2810.4
export CORE_AREA = 20 20 1882.6 2790.4
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/adapt_floorplan.tcl
export POST_MACRO_PLACE_TCL = $(PROJECT_ROOT)/syn/part_blockages.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/adapt_pins.tcl
export IO_PLACER_V = Metal2 Metal4

# The parts are placed by hand, and their blockages keep cells off the edges
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION =

# Global placement counts the routing over the parts as overflow, as in the
# solver, so it is not routability driven
export GPL_ROUTABILITY_DRIVEN = 0

# Hold repair on the bank inputs needs more buffers than the flow allows a
# netlist of port buffers (syn/part_cts.tcl)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(PROJECT_ROOT)/syn/part_cts.tcl

endif
