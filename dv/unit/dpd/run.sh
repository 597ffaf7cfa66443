#!/usr/bin/env bash
# =============================================================================
# run.sh : predistorter unit tests, bit-exact and NMSE
# =============================================================================
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/build_list.sh
export TMPDIR=/tmp

build=build/unit_dpd_tb
tests=${DPD_TESTS:-"bitexact corners timeout nmse"}
seed=${DPD_SEED:-1}
mkdir -p "$build"
status=0

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
sources=()
for file in rtl/common/tdv_pkg.sv rtl/common/tdv_isqrt.sv rtl/common/tdv_power.sv rtl/common/tdv_pwl_gain.sv; do
  if [ -f "$file" ] && ! grep -qs "$(basename "$file")" rtl/dpd/dpd.f; then
    sources+=("$file")
  fi
done
if [ ! -f rtl/dpd/dpd.f ]; then
  echo "FAIL dpd_build: rtl/dpd/dpd.f not found"
  exit 1
fi
if [ ! -f dv/model/tdv_model.py ]; then
  echo "FAIL dpd_model: dv/model/tdv_model.py not found"
  exit 1
fi

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
if ! verilator --binary --timing --assert -Wno-fatal \
  --x-assign unique --x-initial unique --timescale 1ns/1ps \
  --top-module tb_tdv_dpd -Mdir "$build/obj" -o tb_tdv_dpd \
  "${sources[@]}" -f rtl/dpd/dpd.f dv/unit/dpd/tb_tdv_dpd.sv \
  >"$build/build.log" 2>&1; then
  tail -n 20 "$build/build.log"
  echo "FAIL dpd_build: verilator failed (log $build/build.log)"
  exit 1
fi
echo "PASS dpd_build"

# -----------------------------------------------------------------------------
# Vectors, simulation and checks
# -----------------------------------------------------------------------------
# shellcheck disable=SC2086
if ! python3 dv/unit/dpd/dpd_vectors.py gen $tests --dir "$build"; then
  echo "FAIL dpd_vectors: stimulus generation failed"
  exit 1
fi

for test in $tests; do
  # Registers start from random values, so nothing may lean on them
  "$build/obj/tb_tdv_dpd" +plan="$build/$test.plan" +log="$build/$test.log" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" >"$build/$test.sim.log" 2>&1
  rc=$?
  grep -h "tb_tdv_dpd:" "$build/$test.sim.log" | sed 's/^/  /'
  mkdir -p "$build/$test.run"
  rm -f "$build/$test.run/check.log"
  if ! RC=$rc RUN=$test BUILD=$build DIR=$build/$test.run unit_pass unit_dpd; then
    status=1
  fi
  if [ -f "$build/$test.run/check.log" ]; then
    cat "$build/$test.run/check.log"
  else
    tail -n 20 "$build/$test.sim.log"
    echo "FAIL ${test}_sim: simulation stopped with exit $rc (log $build/$test.sim.log)"
  fi
done

exit $status
