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

ifeq ($(INTERP_PARTS),)
$(error tdv_interp: INTERP_PARTS must name the folder of the part views)
endif

INTERP_CELLS = tdv_hb_stage1_block tdv_hb_stage2_block tdv_hb_stage3_block tdv_limiter_block

export ADDITIONAL_LEFS      += $(foreach c,$(INTERP_CELLS),$(INTERP_PARTS)/$(c).lef)
export ADDITIONAL_GDS       += $(foreach c,$(INTERP_CELLS),$(INTERP_PARTS)/$(c).gds)
export ADDITIONAL_SLOW_LIBS += $(foreach c,$(INTERP_CELLS),$(INTERP_PARTS)/$(c)_slow.lib)
export ADDITIONAL_FAST_LIBS += $(foreach c,$(INTERP_CELLS),$(INTERP_PARTS)/$(c)_fast.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach c,$(INTERP_CELLS),$(INTERP_PARTS)/$(c)_typ.lib)

# Each part instance is given the cell of its own layout after elaboration.
# The three stages are one module laid out once per STAGE value.
export SYNTH_BLACKBOXES = tdv_hb_stage tdv_limiter
export PART_CELLS       = u_hb1=tdv_hb_stage1_block \
                          u_hb2=tdv_hb_stage2_block \
                          u_hb3=tdv_hb_stage3_block \
                          u_limiter=tdv_limiter_block
export SYNTH_CANONICALIZE_TCL = $(PROJECT_ROOT)/syn/part_blackbox.tcl

# The parts keep their own rings and stripes. The unit's TopMetal2 stripes
# are drawn over theirs and land on their TopMetal1 pins, and the check after
# the power grid makes sure that each one lies on a part stripe of its net.
export POST_PDN_TCL = $(PROJECT_ROOT)/syn/part_power.tcl

# Four parts in a row above a routing channel
export DIE_AREA  = 0 0 2814 1233.12
export CORE_AREA = 20 20 2794 1213.12
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/interp_floorplan.tcl
export POST_MACRO_PLACE_TCL = $(PROJECT_ROOT)/syn/part_blockages.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/interp_pins.tcl
export IO_PLACER_V = Metal2 Metal4

# The parts are placed by hand, and their blockages keep cells off the edges
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION =

endif
