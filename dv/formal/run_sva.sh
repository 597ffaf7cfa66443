#!/usr/bin/env bash
# =============================================================================
# run_sva.sh : run the concurrent assertions under random stimulus
# =============================================================================
set -u
cd "$(dirname "$0")/../.."

build=${FORMAL_BUILD:-build/formal}/sva
mkdir -p "$build"
failures=0

# Harness, random cycles of its driver, RTL files
benches=(
  "intake_buffers 200000 rtl/intake/tdv_intake_buffers.sv"
  "dpd_switch     200000 rtl/dpd/tdv_dpd_switch.sv rtl/dpd/tdv_dpd_bank.sv"
  "adapt          400000 rtl/common/tdv_adapt_pkg.sv -f rtl/adapt/adapt.f"
)

for entry in "${benches[@]}"; do
  read -r name cycles sources <<<"$entry"
  top="tdv_${name}_formal_tb"
  obj="$build/$name"

  if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Mdir "$obj" --top-module "$top" -o "$top" \
    rtl/common/tdv_pkg.sv $sources "dv/formal/tdv_${name}_formal.sv" "dv/formal/$top.sv" \
    >"$build/$name.build.log" 2>&1; then
    echo "FAIL $name: build failed, see $build/$name.build.log"
    failures=$((failures + 1))
    continue
  fi

  start=$SECONDS
  "$obj/$top" +verilator+rand+reset+2 +verilator+seed+7 >"$build/$name.run.log" 2>&1
  rc=$?
  elapsed=$((SECONDS - start))
  if [ $rc -eq 0 ] && grep -qx "PASS" "$build/$name.run.log" && ! grep -q "Assertion failed" "$build/$name.run.log"; then
    echo "PASS $name: concurrent assertions, $cycles random cycles, ${elapsed} s"
  else
    reason=$(grep -m1 -i "assert\|error\|^FAIL" "$build/$name.run.log")
    echo "FAIL $name: ${reason:-simulation exit $rc}"
    failures=$((failures + 1))
  fi
done

[ $failures -eq 0 ]
