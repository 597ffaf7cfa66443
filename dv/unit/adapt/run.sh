#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the adaptation sequencer testbench
# =============================================================================
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/build_list.sh
export TMPDIR=/tmp

build=${BUILD:-build}/unit_adapt
mkdir -p "$build"

# Warnings do not stop the build here, because make lint owns them
if ! verilator --binary --timing --assert -Wno-fatal --timescale 1ns/1ps -j 2 \
  --x-assign unique --x-initial unique \
  --top-module tdv_adapt_tb --Mdir "$build/obj" -o tdv_adapt_tb \
  rtl/common/tdv_pkg.sv rtl/common/tdv_adapt_pkg.sv -f rtl/adapt/adapt.f \
  dv/unit/adapt/tdv_adapt_tb.sv \
  >"$build/build.log" 2>&1; then
  echo "FAIL build: see $build/build.log"
  tail -n 20 "$build/build.log"
  exit 1
fi

# Flops start from random values, so only reset brings the unit to order
"$build/obj/tdv_adapt_tb" +verilator+rand+reset+2 +verilator+seed+11 | tee "$build/sim.log"
rc=${PIPESTATUS[0]}
RC=$rc LOG=$build/sim.log unit_pass unit_adapt
