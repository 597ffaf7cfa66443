#!/usr/bin/env bash
# =============================================================================
# run.sh : solver unit test against double-precision references
# =============================================================================
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/build_list.sh
export TMPDIR=/tmp

build=${SOLVER_BUILD:-build/unit_solver}
seed=${SOLVER_SEED:-1}
mkdir -p "$build"

if ! python3 -c "import scipy" 2>/dev/null; then
  echo "FAIL solver_scipy: SciPy is not installed (python3 -m pip install scipy)"
  exit 1
fi

if ! python3 dv/unit/solver/solver_vectors.py gen "$build/vectors" "$seed" >"$build/vectors.log" 2>&1; then
  tail -n 20 "$build/vectors.log"
  echo "FAIL solver_vectors: generation failed, see $build/vectors.log"
  exit 1
fi

if ! verilator --binary --timing --assert -j 2 --x-assign unique --x-initial unique --timescale 1ns/1ps \
  -Mdir "$build/obj" --top-module tb_solver -o tb_solver \
  scripts/lint_waivers.vlt rtl/common/tdv_pkg.sv rtl/common/tdv_adapt_pkg.sv rtl/common/tdv_ram_1p.sv \
  -f rtl/solver/solver.f dv/unit/solver/tb_solver.sv \
  >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL solver_build: verilator failed, see $build/build.log"
  exit 1
fi
echo "PASS solver_build"

# Registers start from random values, so nothing may lean on them
"$build/obj/tb_solver" +VECTORS="$build/vectors" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  >"$build/run.log" 2>&1
rc=$?
grep -E '^(PASS|FAIL)' "$build/run.log"
rm -f "$build/check.log"
RC=$rc LOG=$build/run.log BUILD=$build DIR=$build unit_pass unit_solver
status=$?
if [ -f "$build/check.log" ]; then
  cat "$build/check.log"
else
  tail -n 20 "$build/run.log"
  grep -q '^FAIL' "$build/run.log" || echo "FAIL solver_simulation: exit $rc, see $build/run.log"
fi
exit $status
