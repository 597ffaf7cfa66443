#!/usr/bin/env bash
# =============================================================================
# run.sh : regression accumulator unit test
# =============================================================================
set -u
cd "$(dirname "$0")/../../.."
export TMPDIR=/tmp

build=${BUILD:-build}/unit_regress
seed=${REGRESS_SEED:-1}
cases=${REGRESS_CASES:-$(python3 dv/unit/regress/regress_ref.py list)}
mkdir -p "$build"
status=0

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
if ! verilator --binary --timing --assert -Wno-fatal -j 2 \
  --x-assign unique --x-initial unique --timescale 1ns/1ps \
  --top-module tb_tdv_regress -Mdir "$build/obj" -o tb_tdv_regress \
  rtl/common/tdv_pkg.sv rtl/common/tdv_adapt_pkg.sv rtl/common/tdv_isqrt.sv \
  rtl/common/tdv_power.sv rtl/common/tdv_div.sv rtl/common/tdv_pwl_gain.sv \
  -f rtl/regress/regress.f \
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
# REGRESS_GAP sets the replay gap of every case, 0 for the cycle counts
if ! python3 dv/unit/regress/regress_ref.py gen $cases --dir "$build" --seed "$seed" \
  ${REGRESS_GAP:+--gap "$REGRESS_GAP"}; then
  echo "FAIL regress_vectors: stimulus generation failed"
  exit 1
fi

for name in $cases; do
  rm -f "$build/$name.result"
  # Registers start from random values, so nothing may lean on them
  if ! "$build/obj/tb_tdv_regress" +case="$build/$name" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" >"$build/$name.sim.log" 2>&1; then
    tail -n 5 "$build/$name.sim.log"
    echo "FAIL $name: simulation stopped (log $build/$name.sim.log)"
    status=1
    continue
  fi
  if grep -q '^FAIL' "$build/$name.sim.log"; then
    grep '^FAIL' "$build/$name.sim.log" | head -n 5
    echo "FAIL $name: testbench error (log $build/$name.sim.log)"
    status=1
    continue
  fi
  grep -h "tb_tdv_regress: .* passes" "$build/$name.sim.log" | sed 's/^/  /'
  if ! python3 dv/unit/regress/regress_ref.py check "$name" --dir "$build" --seed "$seed"; then
    status=1
  fi
done

exit $status
