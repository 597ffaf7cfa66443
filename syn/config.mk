# =============================================================================
# config.mk : OpenROAD flow configuration for one module
# =============================================================================
export DESIGN_NAME     ?= tdv_top
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export PLATFORM         = ihp-sg13g2
export PROJECT_ROOT    ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# VERILOG_FILES is given by syn/run_synth.sh from the module's file list.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export VERILOG_DEFINES    = -DTDV_SRAM_MACRO
export SDC_FILE           = $(PROJECT_ROOT)/syn/constraint.sdc

# Registers marked keep in the RTL, such as the per-bank request registers of
# the symbol and kernel stores, stay separate flip-flops (syn/synth_keep.tcl).
export SYNTH_CANONICALIZE_TCL = $(PROJECT_ROOT)/syn/synth_keep.tcl

# -----------------------------------------------------------------------------
# Operator mapping
# -----------------------------------------------------------------------------
# Booth multipliers, carry-save adder trees and the area script of ABC gave
# the fewest cells on the multiplier and accumulator test designs with the
# clock met (make mapping).
# A non-empty SYNTH_OPERATIONS_ARGS also drops the Kogge-Stone carry map.
export SYNTH_OPERATIONS_ARGS   ?= -booth -arith_tree
export ABC_AREA                ?= 1
export SYNTH_HIERARCHICAL      ?= 0
export SYNTH_MINIMUM_KEEP_SIZE ?= 2000

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------
SRAM_REF = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAMS    = RM_IHPSG13_1P_1024x64_c2_bm_bist \
           RM_IHPSG13_1P_2048x64_c2_bm_bist \
           RM_IHPSG13_2P_1024x32_c2_bm_bist \
           RM_IHPSG13_2P_256x32_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(SRAMS),$(SRAM_REF)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(SRAMS),$(SRAM_REF)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAMS),$(SRAM_REF)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAMS),$(SRAM_REF)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAMS),$(SRAM_REF)/lib/$(m)_fast_1p32V_m55C.lib)

# The slang front end blackboxes the macros only when ADDITIONAL_LIBS is set.
# The platform already reads the typical libraries, so this names the same files.
export ADDITIONAL_LIBS      = $(ADDITIONAL_TYP_LIBS)

# -----------------------------------------------------------------------------
# Corners and layout
# -----------------------------------------------------------------------------
export CORNERS           = slow fast

# Floorplans and densities of single modules, one file a module
-include $(PROJECT_ROOT)/syn/designs/$(DESIGN_NAME).mk

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.6
export HOLD_SLACK_MARGIN ?= 0.35
export CORE_MARGIN       ?= 20
export MACRO_PLACE_HALO  ?= 20 20
export TNS_END_PERCENT   = 100

# Routability: one site of padding each side of every cell in detailed
# placement (two in global placement) leaves room for the Metal2 vias to the
# cells' pins, and syn/fastroute.tcl reserves Metal2 and Metal3 for them.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT ?= 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= 1
export FASTROUTE_TCL ?= $(PROJECT_ROOT)/syn/fastroute.tcl

# -----------------------------------------------------------------------------
# Hold repair
# -----------------------------------------------------------------------------
# The constraints hold a 0.3 ns uncertainty, and the margin above it covers
# only the move from the repair's estimate to the routed figure.
# syn/hold_repair.tcl takes both PRE hooks of the repairs after the clock
# tree and after global route. It raises the flow's buffer cap to
# HOLD_BUFFER_PERCENT and, where a module .mk sets MACRO_HOLD_MARGIN (ns),
# raises the hold target on the macro inputs alone while a repair runs.
export HOLD_BUFFER_PERCENT ?= 60
export MACRO_HOLD_MARGIN
export PRE_CTS_TCL          = $(PROJECT_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_ROOT)/syn/hold_repair.tcl
