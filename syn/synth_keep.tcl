# =============================================================================
# synth_keep.tcl : keep attributes of registers reach their flip-flops
# =============================================================================
# The front end leaves a keep attribute on the register's wire, where it does
# not stop opt_merge from merging registers with the same input. Copying it to
# the driving cell does.
attrmvcp -copy -attr keep
