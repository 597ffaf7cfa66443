#!/usr/bin/env bash
# =============================================================================
# run_pnr.sh : layout of one module from synthesis to final report
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

# Further arguments are flow variables (NAME=value) that override config.mk.
design=${1:-${DESIGN:-tdv_top}}
shift $(($# > 0 ? 1 : 0))
work=${PNR_WORK:-$PWD/${BUILD:-build}/pnr/$design}
mkdir -p "$work"

files=${PNR_FILES:-$(syn/unit_files.sh "$design")}

# -----------------------------------------------------------------------------
# Floorplan, placement, clock tree, route and final report
# -----------------------------------------------------------------------------
status=0
make -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$PWD/syn/config.mk" \
  DESIGN_NAME="$design" \
  PROJECT_ROOT="$PWD" \
  VERILOG_FILES="$(echo $files)" \
  WORK_HOME="$work" \
  PDN_TCL="$PWD/syn/pdn.tcl" \
  POST_FINAL_REPORT_TCL="$PWD/syn/report_corners.tcl" \
  NUM_CORES="${NUM_CORES:-4}" \
  "$@" \
  finish || status=$?

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
syn/pnr_summary.py "$work" || status=1
exit $status
