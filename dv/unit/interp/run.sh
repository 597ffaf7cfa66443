#!/usr/bin/env bash
# =============================================================================
# run.sh : interpolator unit tests
# =============================================================================
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/build_list.sh
export TMPDIR=/tmp

build=build/unit_interp
seeds=${SEEDS:-"11 12"}
short_seed=${SHORT_SEED:-11}
short_table=dv/tests/cases/tdv_hb_coef_short_pkg.sv
mkdir -p "$build"
status=0

# Coefficient table and filter figures
if ! python3 dv/unit/interp/check_coef.py; then
  status=1
fi

# Testbench builds
# The second build compiles the test-only table in place of the generated
# package, so the stage and latency arithmetic is checked on other lengths.
common=(rtl/common/tdv_pkg.sv rtl/common/tdv_isqrt.sv rtl/common/tdv_power.sv rtl/common/tdv_div.sv)
short_sources=("$short_table")
while read -r file; do
  [ "$file" = rtl/interp/tdv_hb_coef_pkg.sv ] || short_sources+=("$file")
done <rtl/interp/interp.f

build_tb() {
  local name=$1 obj=$2
  local log="$build/${name}_build.log"
  shift 2
  if ! verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
    -O2 --top-module tb_tdv_interp -Mdir "$obj" -o tb_tdv_interp \
    "${common[@]}" "$@" dv/unit/interp/tb_tdv_interp.sv >"$log" 2>&1; then
    tail -n 30 "$log"
    echo "FAIL ${name}_build: see $log"
    return 1
  fi
}

build_tb interp "$build/obj" -f rtl/interp/interp.f || exit 1
build_tb interp_short "$build/obj_short" "${short_sources[@]}" || exit 1

# Model vectors and simulation, one run per seed and table
run_seed() {
  local seed=$1 label=$2 obj=$3 rule=$4
  shift 4
  local vectors="$build/vectors${label}_$seed"
  if ! python3 dv/unit/interp/interp_model.py --seed "$seed" --out "$vectors" "$@"; then
    echo "FAIL interp_model${label}_seed$seed: vector generation failed"
    return 1
  fi
  local log="$build/sim${label}_$seed.log"
  "$obj/tb_tdv_interp" +vectors="$vectors" +seed="$seed" +label="$label" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1
  local rc=$?
  grep -E '^(PASS|FAIL) ' "$log"
  local passed=1
  BUILD=$build RC=$rc RUN=$seed LOG=$log unit_pass "$rule" || passed=0
  if [ $passed -eq 0 ]; then
    grep -E 'Assertion|%Error' "$log" | head -n 5
  fi
  [ ! -f "$vectors/multitone.log" ] || grep -E '^(PASS|FAIL) ' "$vectors/multitone.log"
  if [ $passed -eq 0 ]; then
    echo "FAIL interp_sim${label}_seed$seed: exit $rc, see $log"
    return 1
  fi
}

for seed in $seeds; do
  run_seed "$seed" "" "$build/obj" unit_interp || status=1
done
run_seed "$short_seed" _short "$build/obj_short" unit_interp_short --table "$short_table" || status=1

exit $status
