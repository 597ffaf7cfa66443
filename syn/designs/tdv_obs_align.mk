# =============================================================================
# tdv_obs_align.mk : alignment layout over its routed parts
# =============================================================================
# Only the routed layout assembles the alignment over its parts, as in the
# solver. ALIGN_PARTS names a folder with the views of the nine routed parts,
# made from their layouts by
#   syn/part_abstract.sh tdv_align_<part> <layout> tdv_align_<part>_block <folder>
# Synthesis and placement of the unit keep the parts inside.
ifneq ($(POST_FINAL_REPORT_TCL),)

PARTS_DIR       = $(ALIGN_PARTS)
PART_VIEW_CELLS = tdv_align_store_block \
                  tdv_align_sequence_block \
                  tdv_align_feed_block \
                  tdv_align_lane_block \
                  tdv_align_peak_block \
                  tdv_align_stream_ctrl_block \
                  tdv_align_farrow_block \
                  tdv_align_error_block \
                  tdv_align_solve_block
export SYNTH_BLACKBOXES = tdv_align_store \
                          tdv_align_sequence \
                          tdv_align_feed \
                          tdv_align_lane \
                          tdv_align_peak \
                          tdv_align_stream_ctrl \
                          tdv_align_farrow \
                          tdv_align_error \
                          tdv_align_solve

# The correlator's parts lie in tdv_align_corr and the stream's in
# tdv_align_stream, which are wiring only. The eight lanes share one cell.
export PART_CELLS = u_store=tdv_align_store_block \
                    u_sequence=tdv_align_sequence_block \
                    u_feed=tdv_align_feed_block \
                    g_lane[0].u_lane=tdv_align_lane_block \
                    g_lane[1].u_lane=tdv_align_lane_block \
                    g_lane[2].u_lane=tdv_align_lane_block \
                    g_lane[3].u_lane=tdv_align_lane_block \
                    g_lane[4].u_lane=tdv_align_lane_block \
                    g_lane[5].u_lane=tdv_align_lane_block \
                    g_lane[6].u_lane=tdv_align_lane_block \
                    g_lane[7].u_lane=tdv_align_lane_block \
                    u_peak=tdv_align_peak_block \
                    u_ctrl=tdv_align_stream_ctrl_block \
                    u_farrow=tdv_align_farrow_block \
                    u_error=tdv_align_error_block \
                    u_solve=tdv_align_solve_block
include $(PROJECT_ROOT)/syn/designs/part_assembly.mk

# The store along the lower edge with two rows of parts above it
export DIE_AREA  = 0 0 5778 3820
export CORE_AREA = 20 20 5758 3800

export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/align_floorplan.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/align_pins.tcl

endif
