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
mkdir -p "$build"
status=0

# Coefficient table and filter figures
if ! python3 dv/unit/interp/check_coef.py; then
  status=1
fi

# Testbench build
if ! verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
  -O2 --top-module tb_tdv_interp -Mdir "$build/obj" -o tb_tdv_interp \
  rtl/common/tdv_pkg.sv rtl/common/tdv_isqrt.sv rtl/common/tdv_power.sv rtl/common/tdv_div.sv \
  -f rtl/interp/interp.f dv/unit/interp/tb_tdv_interp.sv >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL interp_build: see $build/build.log"
  exit 1
fi

# Model vectors and simulation, one pair of runs per seed
for seed in $seeds; do
  vectors="$build/vectors_$seed"
  if ! python3 dv/unit/interp/interp_model.py --seed "$seed" --out "$vectors"; then
    echo "FAIL interp_model_seed$seed: vector generation failed"
    status=1
    continue
  fi
  log="$build/sim_$seed.log"
  "$build/obj/tb_tdv_interp" +vectors="$vectors" +seed="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1
  rc=$?
  grep -E '^(PASS|FAIL) ' "$log"
  passed=1
  BUILD=$build RC=$rc RUN=$seed LOG=$log unit_pass unit_interp || passed=0
  if [ $passed -eq 0 ]; then
    grep -E 'Assertion|%Error' "$log" | head -n 5
  fi
  grep -E '^(PASS|FAIL) ' "$vectors/multitone.log"
  if [ $passed -eq 0 ]; then
    echo "FAIL interp_sim_seed$seed: exit $rc, see $log"
    status=1
  fi
done

exit $status
