#!/usr/bin/env bash
# =============================================================================
# run_sva.sh : run the concurrent assertions under random stimulus
# =============================================================================
set -u
cd "$(dirname "$0")/../.."

build=${FORMAL_BUILD:-build/formal}/sva
mkdir -p "$build"
failures=0

# Build threads of each harness, the three sharing the cores
jobs=${JOBS:-$(nproc 2>/dev/null || echo 2)}
threads=$(((jobs + 2) / 3))

# Harness, random cycles of its driver, RTL files
benches=(
  "intake_buffers 200000 rtl/intake/tdv_intake_buffers.sv"
  "dpd_switch     200000 rtl/dpd/tdv_dpd_switch.sv rtl/dpd/tdv_dpd_bank.sv"
  "adapt          400000 rtl/common/tdv_adapt_pkg.sv -f rtl/adapt/adapt.f"
)

# One harness, built and run, its report line written to a file
bench() {
  local name=$1 cycles=$2
  shift 2
  local top="tdv_${name}_formal_tb"
  local obj="$build/$name"

  if ! verilator --binary --timing --assert -j "$threads" -Wno-fatal -Mdir "$obj" --top-module "$top" -o "$top" \
    rtl/common/tdv_pkg.sv "$@" "dv/formal/tdv_${name}_formal.sv" "dv/formal/$top.sv" \
    >"$build/$name.build.log" 2>&1; then
    echo "FAIL $name: build failed, see $build/$name.build.log" >"$build/$name.result"
    return
  fi

  local start=$SECONDS
  "$obj/$top" +verilator+rand+reset+2 +verilator+seed+7 >"$build/$name.run.log" 2>&1
  local rc=$?
  local elapsed=$((SECONDS - start))
  if [ $rc -eq 0 ] && grep -qx "PASS" "$build/$name.run.log" && ! grep -q "Assertion failed" "$build/$name.run.log"; then
    echo "PASS $name: concurrent assertions, $cycles random cycles, ${elapsed} s"
  else
    reason=$(grep -m1 -i "assert\|error\|^FAIL" "$build/$name.run.log")
    echo "FAIL $name: ${reason:-simulation exit $rc}"
  fi >"$build/$name.result"
}

# Harnesses side by side, reported in list order
for entry in "${benches[@]}"; do
  read -r name cycles sources <<<"$entry"
  rm -f "$build/$name.result"
  # shellcheck disable=SC2086
  bench "$name" "$cycles" $sources &
done
wait

for entry in "${benches[@]}"; do
  read -r name _ <<<"$entry"
  result=$(cat "$build/$name.result" 2>/dev/null || echo "FAIL $name: no result")
  echo "$result"
  [[ $result == PASS* ]] || failures=$((failures + 1))
done

[ $failures -eq 0 ]
