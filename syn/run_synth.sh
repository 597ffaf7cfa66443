#!/usr/bin/env bash
# =============================================================================
# run_synth.sh : synthesize one module and time it at slow corner
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

design=${1:-${DESIGN:-tdv_top}}
work=$PWD/${BUILD:-build}/syn/$design
mkdir -p "$work"

files=$(syn/unit_files.sh "$design")

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
make -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$PWD/syn/config.mk" \
  DESIGN_NAME="$design" \
  PROJECT_ROOT="$PWD" \
  VERILOG_FILES="$(echo $files)" \
  WORK_HOME="$work" \
  NUM_CORES="${NUM_CORES:-4}" \
  synth

# -----------------------------------------------------------------------------
# Slow-corner timing
# -----------------------------------------------------------------------------
results=$work/results/ihp-sg13g2/$design/base
reports=$work/reports/ihp-sg13g2/$design/base

NETLIST=$results/1_2_yosys.v DESIGN_NAME=$design SDC_FILE=$PWD/syn/constraint.sdc \
  sta -no_init -no_splash -exit syn/sta_slow.tcl | tee "$work/timing_slow.txt"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
cells=$(grep -m1 -E '^ +[0-9]+ +[0-9.E+]+ +cells$|Number of cells' "$reports/synth_stat.txt" | grep -oE '[0-9]+' | head -n 1)
area=$(grep -m1 'Chip area' "$reports/synth_stat.txt" | grep -oE '[0-9.]+$')
slack=$(grep -m1 '^worst slack max' "$work/timing_slow.txt" | awk '{print $NF}')
echo "$design cells $cells area $area um2 worst slack $slack ns" | tee "$work/summary.txt"
