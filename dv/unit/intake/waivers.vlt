`verilator_config
// =============================================================================
// waivers.vlt : simulation waivers for the intake testbench build
// =============================================================================

// The shared package sizes the 1/4 guard numerator as 6'd64, which truncates.
// Intake never calls guard_points, so the warning does not touch this build.
lint_off -rule WIDTHTRUNC -file "*rtl/common/tdv_pkg.sv" -lines 97
