# =============================================================================
# Makefile : lint, elaboration, tests and synthesis
# =============================================================================
SHELL      := /bin/bash
BUILD      ?= build
TOP        := tdv_top
FILELIST   := rtl/tdv_top.f
SRAM_DIR   ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_MODELS = $(SRAM_DIR)/RM_IHPSG13_1P_1024x64_c2_bm_bist.v \
              $(SRAM_DIR)/RM_IHPSG13_1P_2048x64_c2_bm_bist.v \
              $(SRAM_DIR)/RM_IHPSG13_2P_1024x32_c2_bm_bist.v \
              $(SRAM_DIR)/RM_IHPSG13_2P_256x32_c2_bm_bist.v
export TMPDIR := /tmp

.PHONY: all ci lint elab test coverage formal equiv synth place pnr pnr-report gate gate-top area mapping dpd-figures adapt-figures solver-figures mutants clean

all: ci

# Lint, elaboration, every test, coverage and formal side by side, with one closing count line
ci:
	@scripts/run_checks.sh lint elab test coverage formal

lint:
	@scripts/run_checks.sh lint

elab:
	@scripts/run_checks.sh elab

test:
	@scripts/run_checks.sh test

# DPD datapath figures: bit-exact and NMSE against the floating-point model
dpd-figures:
	@dv/unit/dpd/run.sh

# Closed-loop figures of the eight-round case, mean and spread over its windows
adapt-figures:
	@SECONDS=0; LOOP_BUILD=$(BUILD)/tb_top KNOWN_FAILING=/dev/null dv/tests/run_loop.sh loop_8rounds; status=$$?; \
	echo "commit $$(git rev-parse --short HEAD 2>/dev/null), wall time $$SECONDS s"; exit $$status

# Solver figures: worst relative error against SciPy and worst cycle count
solver-figures:
	@set -o pipefail; dv/unit/solver/run.sh | grep -E '^(FAIL|PASS (sweep_error|cycles))|^worst'

# Line and branch coverage of rtl/ with the test plan's cover points
coverage:
	@dv/coverage/run_coverage.sh

# SymbiYosys proofs and the same properties as SVA in Verilator
formal:
	@dv/formal/run.sh && dv/formal/run_sva.sh

# One unit (DESIGN) against a commit (EQUIV_BASE), the gate a commit
# (EQUIV_GATE) or else the working tree
equiv:
	@dv/formal/equiv.sh

mutants:
	@dv/mutants/run_mutants.sh $(UNITS)

# One module, or the whole block unit by unit, then slow-corner timing
synth:
	@syn/run_synth.sh

# Global placement and repair_design of one module, then its setup slack
place:
	@syn/run_place.sh

# Layout of one module to the final report, then its figures at both corners
pnr:
	@syn/run_pnr.sh

# Figures of every layout in the build folder
pnr-report:
	@syn/pnr_summary.py $(wildcard $(BUILD)/pnr/tdv_*/)

# Unit test and reset check on the routed or synthesized netlist
gate:
	@syn/run_gate.sh

# Top-level cases with one unit as its netlist, GATE_UNITS to pick units
gate-top:
	@syn/run_gate_top.sh

# Cells and area of every unit and the whole block from their synthesis
area:
	@syn/area_table.py $(BUILD)/syn

# Cells and slack of small arithmetic under each operator mapping
mapping:
	@syn/mapping/run_mapping.sh

clean:
	rm -rf $(BUILD)
