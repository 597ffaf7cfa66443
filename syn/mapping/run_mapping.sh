#!/usr/bin/env bash
# =============================================================================
# run_mapping.sh : operator mapping settings on small arithmetic
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp

work=$PWD/${BUILD:-build}/mapping
mkdir -p "$work"

designs="tdv_map_mult16 tdv_map_mult42 tdv_map_acc48"

# Setting name, its SYNTH_OPERATIONS_ARGS and ABC_AREA. An empty argument list
# gives the flow's Kogge-Stone carry map, and a non-empty one drops it. The
# repeated -noabc only keeps the list non-empty.
kogge_stone="-extra-map $FLOW_HOME/platforms/common/lcu_kogge_stone.v"
settings=(
  "default||0"
  "no_kogge_stone|-noabc|0"
  "arith_tree|-arith_tree|0"
  "arith_tree_kogge_stone|-arith_tree $kogge_stone|0"
  "booth|-booth|0"
  "booth_kogge_stone|-booth $kogge_stone|0"
  "booth_arith_tree|-booth -arith_tree|0"
  "booth_arith_tree_kogge_stone|-booth -arith_tree $kogge_stone|0"
  "default_abc_area||1"
  "no_kogge_stone_abc_area|-noabc|1"
  "booth_abc_area|-booth|1"
  "booth_arith_tree_abc_area|-booth -arith_tree|1"
)

files_of() {
  if [ "$1" = tdv_map_mult42 ]; then
    echo "$PWD/rtl/solver/tdv_solver_mult.sv $PWD/syn/mapping/$1.sv"
  else
    echo "$PWD/syn/mapping/$1.sv"
  fi
}

# -----------------------------------------------------------------------------
# Runs, two at a time
# -----------------------------------------------------------------------------
run_one() {
  local design=$1 name=$2 args=$3 area=$4
  local dir=$work/$name/$design
  rm -rf "$dir"
  mkdir -p "$dir"
  SYNTH_WORK=$dir SYNTH_FILES=$(files_of "$design") NUM_CORES=1 \
    syn/run_synth.sh "$design" "SYNTH_OPERATIONS_ARGS=$args" "ABC_AREA=$area" >"$dir/run.log" 2>&1 ||
    echo "$design $name failed, see $dir/run.log" >&2
}

jobs=0
for setting in "${settings[@]}"; do
  for design in $designs; do
    IFS='|' read -r name args area <<<"$setting"
    run_one "$design" "$name" "$args" "$area" &
    jobs=$((jobs + 1))
    if [ $jobs -ge 2 ]; then
      wait -n || true
      jobs=$((jobs - 1))
    fi
  done
done
wait

# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
status=0
printf '%-30s %-16s %8s %12s %10s\n' setting design cells area_um2 slack_ns
for setting in "${settings[@]}"; do
  name=${setting%%|*}
  for design in $designs; do
    summary=$work/$name/$design/summary.txt
    line=$(grep -E "^$design cells [0-9]+ area [0-9.]+ um2 worst slack -?[0-9.]+ ns$" "$summary" 2>/dev/null || true)
    if [ -z "$line" ]; then
      printf '%-30s %-16s %s\n' "$name" "$design" "FAIL no summary"
      status=1
      continue
    fi
    read -r _ _ cells _ area _ _ _ slack _ <<<"$line"
    printf '%-30s %-16s %8s %12s %10s\n' "$name" "$design" "$cells" "$area" "$slack"
  done
done
exit $status
