`verilator_config
// =============================================================================
// waivers.vlt : lint waivers for the alignment unit build
// =============================================================================

// Adaptation constants also serve the regression, solver and sequencer units
lint_off -rule UNUSEDPARAM -file "*rtl/common/tdv_adapt_pkg.sv"
