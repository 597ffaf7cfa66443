`verilator_config
// =============================================================================
// waivers.vlt : Verilator waivers for the guard insertion testbench build
// =============================================================================

// The testbench forces the time base once to test the 32-bit wrap in a short
// run, which Verilator counts as a second writer.
lint_off -rule MULTIDRIVEN -file "*tdv_guard.sv" -match "*timestamp_r*"
