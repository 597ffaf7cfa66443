# =============================================================================
# part_assembly.mk : common settings of a unit over routed parts
# =============================================================================
# Included by the unit file inside its routed-layout branch, after it has set
#   PARTS_DIR         folder of the part views from syn/part_abstract.sh
#   PART_VIEW_CELLS   cells of those views
#   SYNTH_BLACKBOXES  part modules, and PART_CELLS (instance=cell)
ifeq ($(PARTS_DIR),)
$(error $(DESIGN_NAME): the folder of the part views must be given)
endif

# -----------------------------------------------------------------------------
# Part views
# -----------------------------------------------------------------------------
export ADDITIONAL_LEFS      += $(foreach c,$(PART_VIEW_CELLS),$(PARTS_DIR)/$(c).lef)
export ADDITIONAL_GDS       += $(foreach c,$(PART_VIEW_CELLS),$(PARTS_DIR)/$(c).gds)
export ADDITIONAL_SLOW_LIBS += $(foreach c,$(PART_VIEW_CELLS),$(PARTS_DIR)/$(c)_slow.lib)
export ADDITIONAL_FAST_LIBS += $(foreach c,$(PART_VIEW_CELLS),$(PARTS_DIR)/$(c)_fast.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach c,$(PART_VIEW_CELLS),$(PARTS_DIR)/$(c)_typ.lib)

# Each part instance is given the cell of its own layout after elaboration
export SYNTH_CANONICALIZE_TCL = $(PROJECT_ROOT)/syn/part_blackbox.tcl

# The part views have no transition limit on their pins, so the constraints
# set one on every net (syn/constraint.sdc)
export PART_MAX_TRANSITION = 2.5

# -----------------------------------------------------------------------------
# Power and floorplan
# -----------------------------------------------------------------------------
# The parts keep their own rings and stripes. The unit's TopMetal2 stripes
# are drawn over theirs and land on their TopMetal1 pins, and the check after
# the power grid makes sure that each one lies on a part stripe of its net.
export POST_PDN_TCL = $(PROJECT_ROOT)/syn/part_power.tcl

# The parts are placed by hand, and their blockages keep cells off the edges
export POST_MACRO_PLACE_TCL = $(PROJECT_ROOT)/syn/part_blockages.tcl
export MACRO_PLACE_HALO     = 2 2
export IO_PLACER_V          = Metal2 Metal4
export CORE_UTILIZATION     =

# -----------------------------------------------------------------------------
# Placement and clock tree
# -----------------------------------------------------------------------------
# Global placement counts the routing over the parts as overflow, and in the
# solver spent 20 minutes inflating a few hundred cells, so it is not
# routability driven. Global route measures the real congestion.
export GPL_ROUTABILITY_DRIVEN = 0

# Hold repair at the ports needs more buffers than the flow allows a netlist
# of port buffers and repeaters (syn/part_cts.tcl)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(PROJECT_ROOT)/syn/part_cts.tcl
