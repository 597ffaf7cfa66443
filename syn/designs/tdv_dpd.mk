# =============================================================================
# tdv_dpd.mk : predistorter layout over its routed parts
# =============================================================================
# Only the routed layout assembles the predistorter over its parts, as in the
# interpolator. DPD_PARTS names a folder with the views of the eight routed
# parts, made by syn/part_abstract.sh from their layouts:
#   syn/part_abstract.sh tdv_dpd_fir_group <layout> tdv_dpd_fir_group_in_block  <folder> FIR_IN_W=16
#   syn/part_abstract.sh tdv_dpd_fir_group <layout> tdv_dpd_fir_group_out_block <folder> FIR_IN_W=18
#   syn/part_abstract.sh tdv_dpd_fir_sum   <layout> tdv_dpd_fir_sum_in_block    <folder> FIR_IN_W=16 FIR_OUT_W=18
#   syn/part_abstract.sh tdv_dpd_fir_sum   <layout> tdv_dpd_fir_sum_out_block   <folder> FIR_IN_W=18 FIR_OUT_W=16
#   syn/part_abstract.sh tdv_dpd_<part>    <layout> tdv_dpd_<part>_block        <folder>
# for the side, gain, bank and switch parts. Synthesis and placement of the
# unit keep the parts inside.
ifneq ($(POST_FINAL_REPORT_TCL),)

PARTS_DIR       = $(DPD_PARTS)
PART_VIEW_CELLS = tdv_dpd_fir_group_in_block \
                  tdv_dpd_fir_group_out_block \
                  tdv_dpd_fir_sum_in_block \
                  tdv_dpd_fir_sum_out_block \
                  tdv_dpd_side_block \
                  tdv_dpd_gain_block \
                  tdv_dpd_bank_block \
                  tdv_dpd_switch_block

# The tap groups and sums of the two filters are one module each, laid out
# once per filter. They sit in generate loops of tdv_dpd_fir, and their port
# widths differ between the filters, so they are elaborated (PART_MODULES)
# rather than black boxes of the front end.
DPD_GROUPS = 0 1 2 3
export SYNTH_BLACKBOXES = tdv_dpd_side tdv_dpd_gain tdv_dpd_bank tdv_dpd_switch
export PART_MODULES     = tdv_dpd_fir_group tdv_dpd_fir_sum
export PART_CELLS       = $(foreach g,$(DPD_GROUPS),u_fir_in.g_group[$(g)].u_group=tdv_dpd_fir_group_in_block) \
                          $(foreach g,$(DPD_GROUPS),u_fir_out.g_group[$(g)].u_group=tdv_dpd_fir_group_out_block) \
                          u_fir_in.u_sum=tdv_dpd_fir_sum_in_block \
                          u_fir_out.u_sum=tdv_dpd_fir_sum_out_block \
                          u_side=tdv_dpd_side_block \
                          u_gain=tdv_dpd_gain_block \
                          u_bank=tdv_dpd_bank_block \
                          u_switch=tdv_dpd_switch_block
include $(PROJECT_ROOT)/syn/designs/part_assembly.mk

# The two filters on either side of the gain and the bank, the sideband part
# and the switch above the filters
export DIE_AREA  = 0 0 6258.6 2964
export CORE_AREA = 20 20 6238.6 2944
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/dpd_floorplan.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/dpd_pins.tcl

endif
