#!/usr/bin/env bash
# =============================================================================
# run.sh : TR pass engine and step control unit test
# =============================================================================
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/build_list.sh
export TMPDIR=/tmp

build=${BUILD:-build}/unit_tr
seed=${TR_SEED:-1}
mkdir -p "$build"

if ! python3 dv/unit/tr/tr_vectors.py "$build/vectors" "$seed" >"$build/vectors.log" 2>&1; then
  tail -n 20 "$build/vectors.log"
  echo "FAIL: vector generation, see $build/vectors.log"
  exit 1
fi

if ! verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Mdir "$build/obj" --top-module tb_tr -o tb_tr \
  scripts/lint_waivers.vlt rtl/common/tdv_pkg.sv rtl/common/tdv_ram_1p.sv rtl/common/tdv_isqrt.sv \
  rtl/common/tdv_div.sv -f rtl/tr/tr.f dv/unit/tr/tb_tr.sv \
  >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL: build failed, see $build/build.log"
  exit 1
fi

"$build/obj/tb_tr" +VECTORS="$build/vectors" >"$build/run.log" 2>&1
rc=$?
cat "$build/run.log"
if ! RC=$rc LOG=$build/run.log unit_pass unit_tr; then
  grep -q '^FAIL' "$build/run.log" || echo "FAIL: simulation exit $rc"
  exit 1
fi
