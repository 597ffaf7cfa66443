`verilator_config
// =============================================================================
// waivers.vlt : Verilator waivers for the guard insertion testbench build
// =============================================================================

// The package guard table truncates the 1/4 numerator; guard insertion keeps
// its own seven-bit table, so this line is not reached from the unit.
lint_off -rule WIDTHTRUNC -file "*tdv_pkg.sv" -lines 97

// The testbench forces the time base once to test the 32-bit wrap in a short
// run, which Verilator counts as a second writer.
lint_off -rule MULTIDRIVEN -file "*tdv_guard.sv" -match "*timestamp_r*"
