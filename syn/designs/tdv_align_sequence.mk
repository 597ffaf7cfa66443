# =============================================================================
# tdv_align_sequence.mk : alignment sequence part settings
# =============================================================================
# A small part with many ports: the hold delay that its outputs need exceeds
# the common buffer cap of the hold repair
export HOLD_BUFFER_PERCENT = 100

# The hold buffers add about three quarters of the logic area, so the core
# starts emptier than the common setting
export CORE_UTILIZATION = 25
