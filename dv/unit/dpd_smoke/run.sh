#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the DPD bring-up check
# =============================================================================
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/build_list.sh

build=build/unit_dpd_smoke
mkdir -p "$build"

if ! verilator --binary --timing --assert -Wno-fatal -j 2 \
  --top-module tdv_dpd_smoke_tb -Mdir "$build/obj" -o tdv_dpd_smoke_tb \
  rtl/common/tdv_pkg.sv rtl/common/tdv_isqrt.sv rtl/common/tdv_power.sv rtl/common/tdv_pwl_gain.sv \
  -f rtl/dpd/dpd.f \
  dv/unit/dpd_smoke/tdv_dpd_smoke_tb.sv >"$build/build.log" 2>&1; then
  echo "FAIL dpd_smoke: build failed, see $build/build.log"
  tail -n 20 "$build/build.log"
  exit 1
fi

"$build/obj/tdv_dpd_smoke_tb" | tee "$build/run.log"
rc=${PIPESTATUS[0]}
if RC=$rc LOG=$build/run.log unit_pass unit_dpd_smoke; then
  exit 0
fi
grep -q '^FAIL' "$build/run.log" || echo "FAIL dpd_smoke: no result or assertion failure"
exit 1
