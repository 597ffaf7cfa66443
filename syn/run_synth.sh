#!/usr/bin/env bash
# =============================================================================
# run_synth.sh : synthesis of a module or the block, slow-corner timing
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

# Further arguments are flow variables (NAME=value) that override config.mk.
design=${1:-${DESIGN:-tdv_top}}
shift $(($# > 0 ? 1 : 0))
build=$PWD/${BUILD:-build}
work=${SYNTH_WORK:-$build/syn/$design}
mkdir -p "$work"

# Smallest first, so that a unit that runs out of time or memory stops no other.
units="tdv_regs tdv_guard tdv_tr_step tdv_adapt tdv_interp tdv_intake tdv_solver
  tdv_obs_align tdv_dpd tdv_tr_engine tdv_regress"

# FLOW_PREFIX may name a command that every flow run goes through, such as a
# lock that keeps large runs one at a time.
flow_synth() {
  local name=$1 dir=$2 files=$3 target=$4
  shift 4
  ${FLOW_PREFIX:-} make -C "$dir" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$PWD/syn/config.mk" \
    DESIGN_NAME="$name" \
    PROJECT_ROOT="$PWD" \
    VERILOG_FILES="$(echo $files)" \
    WORK_HOME="$dir" \
    NUM_CORES="${NUM_CORES:-4}" \
    "$@" \
    "$target"
}

# A unit whose stamp matches its last finished synthesis keeps its netlist,
# and any other unit is synthesized from a clean folder.
stamp() {
  syn/unit_files.sh "$1" --stamp
}

synth_unit() {
  local unit=$1 dir=$build/syn/$1
  shift
  if [ -s "$dir/results/ihp-sg13g2/$unit/base/1_2_yosys.v" ] &&
    [ "$(cat "$dir/sources.sha1" 2>/dev/null)" = "$(stamp "$unit")" ]; then
    echo "$unit: netlist up to date"
    return 0
  fi
  rm -rf "$dir/results" "$dir/logs" "$dir/reports" "$dir/objects" "$dir/sources.sha1"
  mkdir -p "$dir"
  flow_synth "$unit" "$dir" "$(syn/unit_files.sh "$unit")" synth "$@" >"$dir/flow.log" 2>&1 &&
    stamp "$unit" >"$dir/sources.sha1"
}

results=$work/results/ihp-sg13g2/$design/base
reports=$work/reports/ihp-sg13g2/$design/base
netlists=""

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
if [ "$design" = tdv_top ]; then
  # Every unit is mapped in a run of its own and the top with the units as
  # black boxes, because ABC on the whole block runs out of memory.
  failed=""
  for unit in $units; do
    synth_unit "$unit" "$@" || failed="$failed $unit"
    netlists="$netlists $build/syn/$unit/results/ihp-sg13g2/$unit/base/1_2_yosys.v"
  done
  if [ -n "$failed" ]; then
    syn/area_table.py "$build/syn" || true
    echo "FAIL: synthesis of$failed, see flow.log in each work folder"
    exit 1
  fi

  # The flow's own netlist check cannot read the parameters that the black
  # boxes keep, so the top stops at the Yosys netlist. The parameters are the
  # units' defaults and are dropped before timing.
  flow_synth "$design" "$work" "$(syn/unit_files.sh "$design")" "$results/1_2_yosys.v" \
    SYNTH_BLACKBOXES="$(echo $units)" "$@"
  perl -0pe 's/(\n\s*tdv_\w+) #\([^()]*(?:\([^()]*\)[^()]*)*\)\s*(u_\w+ \()/$1 $2/g' \
    "$results/1_2_yosys.v" >"$work/top_glue.v"
  netlists="$work/top_glue.v$netlists"
else
  flow_synth "$design" "$work" "${SYNTH_FILES:-$(syn/unit_files.sh "$design")}" synth "$@"
  [ -n "${SYNTH_FILES:-}" ] || stamp "$design" >"$work/sources.sha1"
  netlists=$results/1_2_yosys.v
fi

# -----------------------------------------------------------------------------
# Slow-corner timing
# -----------------------------------------------------------------------------
NETLIST=$netlists DESIGN_NAME=$design SDC_FILE=$PWD/syn/constraint.sdc \
  sta -no_init -no_splash -exit syn/sta_slow.tcl >"$work/timing_slow.txt" 2>&1
if grep -q 'Creating black box' "$work/timing_slow.txt"; then
  grep 'Creating black box' "$work/timing_slow.txt"
  echo "FAIL: $design has cells without a netlist"
  exit 1
fi
grep -m2 -E '^(worst slack|tns) max' "$work/timing_slow.txt"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
slack=$(grep -m1 '^worst slack max' "$work/timing_slow.txt" | awk '{print $NF}')
if [ "$design" = tdv_top ]; then
  syn/area_table.py "$build/syn"
  echo "$design worst slack $slack ns" | tee "$work/summary.txt"
else
  cells=$(grep -m1 -E '^ +[0-9]+ +[0-9.E+]+ +cells$|Number of cells' "$reports/synth_stat.txt" | grep -oE '[0-9]+' | head -n 1)
  area=$(grep -m1 'Chip area' "$reports/synth_stat.txt" | grep -oE '[0-9.]+$')
  echo "$design cells $cells area $area um2 worst slack $slack ns" | tee "$work/summary.txt"
fi

# -----------------------------------------------------------------------------
# Register copies
# -----------------------------------------------------------------------------
if [ "$design" != tdv_top ]; then
  syn/check_copies.py "$design" "$results/1_2_yosys.v"
fi
