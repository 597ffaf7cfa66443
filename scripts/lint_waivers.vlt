`verilator_config
// =============================================================================
// lint_waivers.vlt : Verilator lint waivers with reasons
// =============================================================================

// PDK SRAM models are third-party files read only for their port lists
lint_off -file "*/sg13g2_sram/verilog/*"

// The same for the two-port models, whose timing-check nets the file waiver
// above does not reach in Verilator 5.052
lint_off -rule UNUSEDSIGNAL -file "*/sg13g2_sram/verilog/RM_IHPSG13_2P_*" -match "*"

// Package constants also serve the TR and adaptation units and the testbench
lint_off -rule UNUSEDPARAM -file "*rtl/common/tdv_pkg.sv"

// Cause bit numbers and the gain format name fields for software and the
// testbench, and the design reads the packed fields instead
lint_off -rule UNUSEDPARAM -file "*rtl/common/tdv_adapt_pkg.sv"
