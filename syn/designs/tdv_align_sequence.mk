# =============================================================================
# tdv_align_sequence.mk : alignment sequence part settings
# =============================================================================
# A small part with many ports: the hold delay that its outputs need exceeds
# the common buffer cap of the hold repair
export HOLD_BUFFER_PERCENT = 100
