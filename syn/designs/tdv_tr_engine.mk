# =============================================================================
# tdv_tr_engine.mk : TR pass engine layout over its routed parts
# =============================================================================
# Only the routed layout assembles the engine over its parts, as in the
# solver. TR_PARTS names a folder with the views of the four routed parts,
# made from their layouts by
#   syn/part_abstract.sh tdv_tr_<part> <layout> tdv_tr_<part>_block <folder>
# Synthesis and placement of the unit keep the parts inside.
ifneq ($(POST_FINAL_REPORT_TCL),)

PARTS_DIR       = $(TR_PARTS)
PART_VIEW_CELLS = tdv_tr_kernel_store_block \
                  tdv_tr_slot_block \
                  tdv_tr_sweep_block \
                  tdv_tr_peak_block
export SYNTH_BLACKBOXES = tdv_tr_kernel_store \
                          tdv_tr_slot \
                          tdv_tr_sweep \
                          tdv_tr_peak

# The sixteen lanes are one layout, placed once for each kernel bank
TR_LANES = 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15
export PART_CELLS = u_kernel_store=tdv_tr_kernel_store_block \
                    u_sweep=tdv_tr_sweep_block \
                    u_peak=tdv_tr_peak_block \
                    $(foreach lane,$(TR_LANES),g_slot[$(lane)].u_slot=tdv_tr_slot_block)
include $(PROJECT_ROOT)/syn/designs/part_assembly.mk

# Lanes below and above the kernel store, the sweep and the peak search at
# its left end, channels of 131 um or more around every part
export DIE_AREA  = 0 0 9930.6 3390
export CORE_AREA = 20 20 9910.6 3370
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/tr_engine_floorplan.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/tr_engine_pins.tcl

endif
