#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the intake bring-up testbench
# =============================================================================
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/build_list.sh

build=${BUILD:-build}/unit_intake
mkdir -p "$build"

if ! verilator --binary --timing --assert -j 0 \
  --x-assign unique --x-initial unique --timescale 1ns/1ps \
  --top-module tb_intake -Mdir "$build/obj" -o tb_intake \
  rtl/common/tdv_pkg.sv rtl/common/tdv_ram_1p.sv -f rtl/intake/intake.f \
  dv/unit/intake/tb_intake.sv >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL intake: build failed (see $build/build.log)"
  exit 1
fi

# Random initial state of every register and RAM word
"$build/obj/tb_intake" +verilator+rand+reset+2 +verilator+seed+7 2>&1 | tee "$build/sim.log"
status=${PIPESTATUS[0]}

if ! RC=$status LOG=$build/sim.log unit_pass unit_intake; then
  grep -q "^FAIL" "$build/sim.log" || echo "FAIL intake: simulation exit $status"
  exit 1
fi
