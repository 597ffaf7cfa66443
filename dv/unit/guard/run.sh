#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the guard insertion bring-up testbench
# =============================================================================
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/build_list.sh

build=build/unit_guard
mkdir -p "$build"

if ! verilator --binary --timing --assert -j 0 -Mdir "$build/obj" --top-module tb_guard \
  -o tb_guard dv/unit/guard/waivers.vlt rtl/common/tdv_pkg.sv -f rtl/guard/guard.f dv/unit/guard/tb_guard.sv \
  >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL: build failed, see $build/build.log"
  exit 1
fi

"$build/obj/tb_guard" >"$build/run.log" 2>&1
rc=$?
cat "$build/run.log"
if ! RC=$rc LOG=$build/run.log unit_pass unit_guard; then
  grep -q '^FAIL' "$build/run.log" || echo "FAIL: simulation exit $rc"
  exit 1
fi
