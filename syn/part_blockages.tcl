# =============================================================================
# part_blockages.tcl : placement blockages over the part blocks of a unit
# =============================================================================
source [file join [file dirname [info script]] macro_blockages.tcl]

macro_blockages each_macro
