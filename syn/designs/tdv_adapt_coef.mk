# =============================================================================
# tdv_adapt_coef.mk : die of one working coefficient plane
# =============================================================================
# The die is set by the plane's 2,727 pins (its plane of both banks in, its
# plane of the working set out), which need 2,618 um of edge at two tracks
# apart. At 0.9 mm they fill about three quarters of the edge, as in the DPD
# bank part, and the logic fills under a third of the core.
export DIE_AREA  = 0 0 900 900
export CORE_AREA = 20.16 22.68 879.84 876.96

# The die above sets the core, so no utilization is given
export CORE_UTILIZATION =
