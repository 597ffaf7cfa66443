#!/usr/bin/env bash
# =============================================================================
# run.sh : regression accumulator unit test
# =============================================================================
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/build_list.sh
export TMPDIR=/tmp

build=${BUILD:-build}/unit_regress
seed=${REGRESS_SEED:-1}
cases=${REGRESS_CASES:-$(python3 dv/unit/regress/regress_ref.py list)}
mkdir -p "$build"
status=0

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# Packages first, then every shared module, so the unit may use any wrapper
common=(rtl/common/tdv_pkg.sv rtl/common/tdv_adapt_pkg.sv)
for file in rtl/common/*.sv; do
  case "$file" in
    *_pkg.sv) ;;
    *) common+=("$file") ;;
  esac
done

if ! verilator --binary --timing --assert -Wno-fatal -j 2 \
  --x-assign unique --x-initial unique --timescale 1ns/1ps \
  --top-module tb_tdv_regress -Mdir "$build/obj" -o tb_tdv_regress \
  "${common[@]}" -f rtl/regress/regress.f \
  dv/unit/regress/tb_tdv_regress.sv >"$build/build.log" 2>&1; then
  tail -n 20 "$build/build.log"
  echo "FAIL regress_build: verilator failed (log $build/build.log)"
  exit 1
fi
echo "PASS regress_build"

# -----------------------------------------------------------------------------
# Stimulus, simulation and checks
# -----------------------------------------------------------------------------
# shellcheck disable=SC2086
# REGRESS_GAP sets the replay gap percentage of every case
if ! python3 dv/unit/regress/regress_ref.py gen $cases --dir "$build" --seed "$seed" \
  ${REGRESS_GAP:+--gap "$REGRESS_GAP"}; then
  echo "FAIL regress_vectors: stimulus generation failed"
  exit 1
fi

# One case: simulate, then compare with the model; the report goes to NAME.out
run_case() {
  local name=$1
  rm -f "$build/$name.result" "$build/$name.cycles"
  # Registers start from random values, so nothing may lean on them
  if ! "$build/obj/tb_tdv_regress" +case="$build/$name" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" >"$build/$name.sim.log" 2>&1; then
    tail -n 5 "$build/$name.sim.log"
    echo "FAIL $name: simulation stopped (log $build/$name.sim.log)"
    return 1
  fi
  if grep -q '^FAIL' "$build/$name.sim.log"; then
    grep '^FAIL' "$build/$name.sim.log" | head -n 5
    echo "FAIL $name: testbench error (log $build/$name.sim.log)"
    return 1
  fi
  grep -h "tb_tdv_regress: .* passes" "$build/$name.sim.log" | sed 's/^/  /'
  # A failed simulation returned above, so the rule sees exit 0
  mkdir -p "$build/$name.run"
  RC=0 RUN=$name LOG=$build/$name.sim.log BUILD=$build DIR=$build/$name.run REGRESS_SEED=$seed \
    unit_pass unit_regress || echo "FAIL $name: pass rule not met"
  cat "$build/$name.run/check.log"
}

# Cases run REGRESS_JOBS at a time, longest first as listed
jobs=${REGRESS_JOBS:-2}
for name in $cases; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_case "$name" >"$build/$name.out" 2>&1 &
done
wait

for name in $cases; do
  cat "$build/$name.out"
  if grep -q '^FAIL' "$build/$name.out"; then
    status=1
  elif ! grep -q "^PASS $name:" "$build/$name.out"; then
    echo "FAIL $name: no result line (report $build/$name.out)"
    status=1
  fi
done

# -----------------------------------------------------------------------------
# Cycle formula
# -----------------------------------------------------------------------------
# shellcheck disable=SC2086
if [ -z "${REGRESS_GAP:-}" ] && ! BUILD=$build RUNS=$cases unit_final unit_regress; then
  status=1
fi

exit $status
