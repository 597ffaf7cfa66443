#!/usr/bin/env bash
# =============================================================================
# run_place.sh : place one module and time it at slow corner
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

design=${1:-${DESIGN:-tdv_top}}
# Placement shares the synthesis folder, so that one run gives both reports.
work=$PWD/${BUILD:-build}/syn/$design
mkdir -p "$work"

files=$(syn/unit_files.sh "$design")

flow=(make -C "$work" -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$PWD/syn/config.mk"
  DESIGN_NAME="$design"
  PROJECT_ROOT="$PWD"
  VERILOG_FILES="$(echo $files)"
  WORK_HOME="$work"
  PDN_TCL="$PWD/syn/pdn.tcl"
  NUM_CORES="${NUM_CORES:-2}")

# -----------------------------------------------------------------------------
# Synthesis to global placement and repair_design
# -----------------------------------------------------------------------------
"${flow[@]}" synth
syn/unit_files.sh "$design" --stamp >"$work/sources.sha1"
"${flow[@]}" place

# -----------------------------------------------------------------------------
# Slow-corner timing with estimated parasitics
# -----------------------------------------------------------------------------
"${flow[@]}" RUN_SCRIPT="$PWD/syn/sta_place.tcl" RUN_LOG_NAME_STEM=sta_place run \
  >"$work/timing_place.txt" 2>&1

reports=$work/reports/ihp-sg13g2/$design/base
cells=$(grep -m1 '^design cells' "$work/timing_place.txt" | awk '{print $3}')
slack=$(grep -m1 '^worst slack max' "$work/timing_place.txt" | awk '{print $NF}')
echo "$design placed cells $cells worst slack $slack ns" | tee "$work/place_summary.txt"

# -----------------------------------------------------------------------------
# Register copies
# -----------------------------------------------------------------------------
syn/check_copies.py "$design" "$work/results/ihp-sg13g2/$design/base/1_2_yosys.v"
