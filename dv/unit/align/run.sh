#!/usr/bin/env bash
# =============================================================================
# run.sh : observation alignment unit test
# =============================================================================
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/build_list.sh
export TMPDIR=/tmp

build=${ALIGN_BUILD:-build/unit_align}
seed=${ALIGN_SEED:-1}
mkdir -p "$build"

if ! python3 rtl/align/gen_recip_seed.py --check; then
  exit 1
fi

if ! python3 dv/unit/align/align_vectors.py "$build/vectors" "$seed" >"$build/vectors.log" 2>&1; then
  tail -n 20 "$build/vectors.log"
  echo "FAIL vectors: generation failed, see $build/vectors.log"
  exit 1
fi

if ! verilator --binary --timing --assert --x-assign unique --x-initial unique \
  --timescale 1ns/1ps -j "${JOBS:-2}" -Mdir "$build/obj" --top-module tb_align -o tb_align \
  -Wno-fatal scripts/lint_waivers.vlt rtl/common/tdv_pkg.sv rtl/common/tdv_adapt_pkg.sv \
  rtl/common/tdv_ram_1p.sv rtl/common/tdv_isqrt.sv -f rtl/align/align.f \
  dv/unit/align/tb_align.sv >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL build: verilator failed, see $build/build.log"
  exit 1
fi

# Flops start from random values, so only reset brings the unit to order
"$build/obj/tb_align" +VECTORS="$build/vectors" +verilator+rand+reset+2 \
  +verilator+seed+"$seed" >"$build/run.log" 2>&1
rc=$?
cat "$build/run.log"
if ! RC=$rc LOG=$build/run.log unit_pass unit_align; then
  grep -q '^FAIL' "$build/run.log" || echo "FAIL run: simulation exit $rc"
  exit 1
fi
