#!/usr/bin/env bash
# =============================================================================
# run_gate.sh : unit test and reset check on a netlist
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

design=${1:-${DESIGN:-tdv_guard}}
# GATE_STAGE=synth takes the netlist of make synth in place of the routed one.
case ${GATE_STAGE:-route} in
  route) stage_netlist=pnr/$design/results/ihp-sg13g2/$design/base/6_final.v ;;
  synth) stage_netlist=syn/$design/results/ihp-sg13g2/$design/base/1_2_yosys.v ;;
  *)
    echo "FAIL: GATE_STAGE must be route or synth"
    exit 1
    ;;
esac
netlist=${GATE_NETLIST:-${BUILD:-build}/$stage_netlist}
work=${BUILD:-build}/gate/$design
source syn/gate_common.sh

# -----------------------------------------------------------------------------
# Whole block
# -----------------------------------------------------------------------------
# The block runs from the netlists of make synth DESIGN=tdv_top (the top-level
# glue and every unit under its own module prefix) with the macro models.
if [ "$design" = tdv_top ]; then
  syn_top=${BUILD:-build}/syn/tdv_top
  work=${BUILD:-build}/gate/tdv_top
  gate_case=${GATE_CASE:-dv/tests/cases/gate_tr_frozen.json}
  block_models=("${sram_models[@]}")
  block_stage=${GATE_BLOCK:-case reset}
  mkdir -p "$work"

  # The case bench on the RTL in Verilator, because Icarus cannot read the
  # RTL's assertions. This is the reference run for the netlist.
  if [ "$block_stage" = rtl ]; then
    run_dir=$work/rtl_run
    rm -rf "$run_dir"
    mkdir -p "$run_dir"
    python3 dv/model/gen_vectors.py "$gate_case" "$run_dir" --gate >"$run_dir/gen.log" 2>&1 || {
      tail -n 1 "$run_dir/gen.log"
      echo "FAIL: tdv_top case vectors, see $run_dir/gen.log"
      exit 1
    }
    verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
      -j "${JOBS:-2}" -f rtl/tdv_top.f dv/tb/tdv_tb_gate_top.sv --top-module tdv_tb_gate_top \
      -Mdir "$work/rtl_obj" -o tb_gate >"$work/rtl_build.log" 2>&1 || {
      tail -n 20 "$work/rtl_build.log"
      echo "FAIL: tdv_top case build on the RTL, see $work/rtl_build.log"
      exit 1
    }
    "$work/rtl_obj/tb_gate" +run_dir="$run_dir" +verilator+rand+reset+2 >"$run_dir/sim.log" 2>&1 || true
    if grep -q '^TB_RESULT PASS' "$run_dir/sim.log" && python3 dv/model/check_top.py "$run_dir" >"$run_dir/check.log" 2>&1; then
      echo "PASS: tdv_top $(basename "$gate_case" .json) on the RTL with the gate-level bench"
      exit 0
    fi
    grep -m 1 '^TB_RESULT' "$run_dir/sim.log" || tail -n 5 "$run_dir/sim.log"
    echo "FAIL: tdv_top $(basename "$gate_case" .json) on the RTL with the gate-level bench, see $run_dir"
    exit 1
  fi

  mapfile -t block_netlists < <(sed -n 's/^netlist //p' "$syn_top/netlists.txt" 2>/dev/null)
  if [ ${#block_netlists[@]} -eq 0 ]; then
    echo "FAIL: no block netlist list $syn_top/netlists.txt, run make synth DESIGN=tdv_top first"
    exit 1
  fi
  for netlist in "${block_netlists[@]}"; do
    [ -s "$netlist" ] || {
      echo "FAIL: missing netlist $netlist"
      exit 1
    }
  done
  mkdir -p "$work"
  status=0

  # Top-level case in Icarus from unknown state, with the cells' own Verilog
  # models. The bench compares the DAC stream and the reads with the model's
  # files as it runs, and check_top.py then judges its logs like an RTL run.
  if [[ " $block_stage " == *" case "* ]]; then
    run_dir=$work/run
    rm -rf "$run_dir"
    mkdir -p "$run_dir"
    cp "$gate_case" "$run_dir/case.json"
    python3 dv/model/gen_vectors.py "$gate_case" "$run_dir" --gate >"$run_dir/gen.log" 2>&1 || {
      tail -n 1 "$run_dir/gen.log"
      echo "FAIL: tdv_top case vectors, see $run_dir/gen.log"
      exit 1
    }
    if ! /usr/bin/time -v iverilog -g2012 -gno-specify -Wno-timescale -o "$work/case.vvp" \
      -s tdv_tb_gate_top "${cells[@]}" "${block_netlists[@]}" "${block_models[@]}" \
      dv/tb/tdv_tb_gate_top.sv >"$work/case_build.log" 2>&1; then
      grep -E 'Maximum resident|Elapsed' "$work/case_build.log"
      grep -v 'sorry: ifnone' "$work/case_build.log" | tail -n 20
      echo "FAIL: tdv_top case build, see $work/case_build.log"
      status=1
    else
      grep -E 'Maximum resident|Elapsed' "$work/case_build.log"

      # Each line of the run carries the wall-clock second it was printed in,
      # which gives the speed from the progress lines.
      /usr/bin/time -v -o "$run_dir/time.log" timeout "${GATE_TIMEOUT:-7200}" \
        vvp -n "$work/case.vvp" +run_dir="$run_dir" 2>&1 |
        while IFS= read -r line; do printf '%(%s)T %s\n' -1 "$line"; done >"$run_dir/sim.log" || true
      grep -E 'Maximum resident|Elapsed' "$run_dir/time.log"
      awk '$2 == "TB_PROGRESS" { if (!first) { first = $1; cycle = $4 } last = $1; end = $4 }
        END { if (last > first) printf "tdv_top case speed %.1f cycles/s over %d cycles\n",
          (end - cycle) / (last - first), end - cycle }' "$run_dir/sim.log"
      check_rc=0
      python3 dv/model/check_top.py "$run_dir" >"$run_dir/check.log" 2>&1 || check_rc=$?
      result=$(grep -m 1 ' TB_RESULT' "$run_dir/sim.log" | cut -d' ' -f2- || true)
      if [ "$result" = "TB_RESULT PASS" ] && [ $check_rc -eq 0 ]; then
        echo "PASS: tdv_top $(basename "$gate_case" .json) on the netlist, DAC stream bit-exact to the model"
      else
        echo "${result:-no TB_RESULT line, see $run_dir/sim.log}"
        grep -E '^(PASS|FAIL) ' "$run_dir/check.log" | tail -n 1
        echo "FAIL: tdv_top $(basename "$gate_case" .json) on the netlist, see $run_dir"
        status=1
      fi
    fi
  fi

  # Reset from unknown state in Icarus, with the cells' own Verilog models
  if [[ " $block_stage " == *" reset "* ]]; then
    if ! /usr/bin/time -v iverilog -g2012 -gno-specify -Wno-timescale -o "$work/reset.vvp" \
      -s tdv_top_reset_tb "${cells[@]}" "${block_netlists[@]}" "${block_models[@]}" \
      rtl/common/tdv_pkg.sv syn/gate/tdv_top_reset_tb.sv >"$work/reset_build.log" 2>&1; then
      grep -E 'Maximum resident|Elapsed' "$work/reset_build.log"
      grep -v 'sorry: ifnone' "$work/reset_build.log" | tail -n 20
      echo "FAIL: tdv_top reset check build, see $work/reset_build.log"
      status=1
    else
      grep -E 'Maximum resident|Elapsed' "$work/reset_build.log"
      /usr/bin/time -v timeout "${GATE_TIMEOUT:-7200}" vvp -n "$work/reset.vvp" >"$work/reset.log" 2>&1 || true
      grep -E 'Maximum resident|Elapsed' "$work/reset.log"
      if grep -q '^PASS' "$work/reset.log" && ! grep -q '^FAIL' "$work/reset.log"; then
        echo "PASS: tdv_top reset from unknown state"
      else
        grep -E '^(FAIL|unknown)' "$work/reset.log" | head -n 5
        echo "FAIL: tdv_top reset from unknown state, see $work/reset.log"
        status=1
      fi
    fi
  fi
  exit $status
fi

# The unit test runs with the netlist in place of the module's RTL, behind a
# shell with the RTL ports, and the rest of its unit from the RTL.
unit_vectors=()
unit_flags=()
unit_args=()
unit_runner=run_single
case $design in
  tdv_guard)
    unit_top=tb_guard
    unit_bench=(dv/unit/guard/tb_guard.sv)
    reset_top=tdv_guard_reset_tb
    reset_bench=(syn/gate/tdv_guard_reset_tb.sv)
    shell=(rtl/common/tdv_pkg.sv syn/gate/tdv_guard_shell.sv)
    ;;
  tdv_tr_kernel_store)
    unit_top=tb_tr
    mapfile -t unit_rtl < <(grep -v "/$design.sv\$" rtl/tr/tr.f)
    unit_bench=(rtl/common/tdv_ram_1p.sv rtl/common/tdv_isqrt.sv rtl/common/tdv_div.sv
      "${unit_rtl[@]}" dv/unit/tr/tb_tr.sv)
    unit_vectors=(dv/unit/tr/tr_vectors.py "$work/vectors" 1)
    unit_flags=(--timescale 1ns/1ps)
    unit_args=(+VECTORS="$work/vectors")
    reset_top=tdv_tr_kernel_store_reset_tb
    reset_bench=(syn/gate/tdv_tr_kernel_store_reset_tb.sv)
    shell=(rtl/common/tdv_pkg.sv syn/gate/tdv_tr_kernel_store_shell.sv)
    ;;
  tdv_dpd_gain)
    unit_top=tb_tdv_dpd
    mapfile -t unit_rtl < <(grep -v "/$design.sv\$" rtl/dpd/dpd.f)
    unit_bench=("${unit_rtl[@]}" dv/unit/dpd/tb_tdv_dpd.sv)
    unit_flags=(--timescale 1ns/1ps)
    unit_runner=run_dpd
    reset_top=tdv_dpd_gain_reset_tb
    reset_bench=(syn/gate/tdv_dpd_gain_reset_tb.sv)
    shell=(rtl/common/tdv_pkg.sv syn/gate/tdv_dpd_gain_shell.sv)
    ;;
  tdv_regress)
    unit_top=tb_tdv_regress
    mapfile -t unit_rtl < <(ls rtl/common/*.sv | grep -v '_pkg\.sv$')
    unit_bench=("${unit_rtl[@]}" dv/unit/regress/tb_tdv_regress.sv)
    unit_flags=(--timescale 1ns/1ps)
    unit_runner=run_regress
    reset_top=tdv_regress_reset_tb
    reset_bench=(syn/gate/tdv_regress_reset_tb.sv)
    shell=(rtl/common/tdv_pkg.sv rtl/common/tdv_adapt_pkg.sv syn/gate/tdv_regress_shell.sv)
    ;;
  tdv_solver)
    unit_top=tb_solver
    unit_bench=(dv/unit/solver/tb_solver.sv)
    unit_vectors=(dv/unit/solver/solver_vectors.py gen "$work/vectors" 1)
    unit_flags=(--timescale 1ns/1ps)
    unit_runner=run_solver
    reset_top=tdv_solver_reset_tb
    reset_bench=(syn/gate/tdv_solver_reset_tb.sv)
    shell=(rtl/common/tdv_pkg.sv rtl/common/tdv_adapt_pkg.sv rtl/solver/tdv_solver_pkg.sv
      syn/gate/tdv_solver_shell.sv)
    ;;
  tdv_solver_store)
    unit_top=tb_solver
    mapfile -t unit_rtl < <(grep -v -e "/$design.sv\$" -e '_pkg\.sv$' rtl/solver/solver.f)
    unit_bench=("${unit_rtl[@]}" dv/unit/solver/tb_solver.sv)
    unit_vectors=(dv/unit/solver/solver_vectors.py gen "$work/vectors" 1)
    unit_flags=(--timescale 1ns/1ps)
    unit_runner=run_solver
    reset_top=tdv_solver_store_reset_tb
    reset_bench=(syn/gate/tdv_solver_store_reset_tb.sv)
    shell=(rtl/common/tdv_pkg.sv rtl/common/tdv_adapt_pkg.sv rtl/solver/tdv_solver_pkg.sv
      syn/gate/tdv_solver_store_shell.sv)
    ;;
  tdv_intake_store_slice)
    unit_top=tb_intake
    mapfile -t unit_rtl < <(grep -v "/$design.sv\$" rtl/intake/intake.f)
    unit_bench=("${unit_rtl[@]}" dv/unit/intake/tb_intake.sv)
    unit_flags=(--timescale 1ns/1ps)
    reset_top=tdv_intake_store_slice_reset_tb
    reset_bench=(syn/gate/tdv_intake_store_slice_reset_tb.sv)
    shell=(rtl/common/tdv_pkg.sv syn/gate/tdv_intake_store_slice_shell.sv)
    ;;
  *)
    echo "FAIL: no gate-level bench for $design"
    exit 1
    ;;
esac

if [ ! -f "$netlist" ]; then
  echo "FAIL: no netlist $netlist, run make pnr or make synth DESIGN=$design first"
  exit 1
fi
mkdir -p "$work"

# -----------------------------------------------------------------------------
# Netlist under its own name, behind the shell with the RTL ports
# -----------------------------------------------------------------------------
gate_rename "$design" "$netlist" "$work" || exit 1

check() {
  local name=$1 log=$2
  if ! grep -q '^PASS' "$log" || grep -q '^FAIL' "$log"; then
    tail -n 5 "$log"
    echo "FAIL: $design $name, see $log"
    exit 1
  fi
  echo "PASS: $design $name"
}

# -----------------------------------------------------------------------------
# Unit test in Verilator from random register values
# -----------------------------------------------------------------------------
# The bench leaves out what it cannot do on a netlist when TDV_GATE_LEVEL is
# defined.
gate_function "$design" "$work" || exit 1
if [ ${#unit_vectors[@]} -gt 0 ] && ! python3 "${unit_vectors[@]}" >"$work/vectors.log" 2>&1; then
  tail -n 20 "$work/vectors.log"
  echo "FAIL: $design unit test vectors, see $work/vectors.log"
  exit 1
fi
# The model is compiled at -O1 and its initial code at -O0, because -Os
# takes hours of compiler time on a netlist of 200,000 cells.
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -DTDV_GATE_LEVEL -j "${JOBS:-2}" --x-assign unique --x-initial unique "${unit_flags[@]}" \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
  -Mdir "$work/obj" --top-module "$unit_top" -o "$unit_top" \
  "$work/netlist_function.v" "${sram_models[@]}" "${shell[@]}" "${unit_bench[@]}" \
  >"$work/unit_build.log" 2>&1; then
  tail -n 20 "$work/unit_build.log"
  echo "FAIL: $design unit test build, see $work/unit_build.log"
  exit 1
fi
bench=$work/obj/$unit_top
seed_args=(+verilator+rand+reset+2 +verilator+seed+7)

# One run of the bench, which prints its own verdict
run_single() {
  timeout 1800 "$bench" "${seed_args[@]}" "${unit_args[@]}" 2>&1 || true
}

# Every test of the DPD unit test, each compared with the model afterwards
run_dpd() {
  local tests=${DPD_TESTS:-"bitexact corners timeout nmse"} test
  # shellcheck disable=SC2086
  python3 dv/unit/dpd/dpd_vectors.py gen $tests --dir "$work" >"$work/vectors.log" 2>&1 ||
    echo "FAIL dpd_vectors: see $work/vectors.log"
  for test in $tests; do
    if ! timeout 3600 "$bench" +plan="$work/$test.plan" +log="$work/$test.log" "${seed_args[@]}" \
      >"$work/$test.sim.log" 2>&1; then
      echo "FAIL ${test}_sim: see $work/$test.sim.log"
      continue
    fi
    python3 dv/unit/dpd/dpd_vectors.py check "$test" --dir "$work" 2>&1
  done
}

# The solver's matrices, then the relative error against SciPy
run_solver() {
  timeout 7200 "$bench" +VECTORS="$work/vectors" "${seed_args[@]}" >"$work/solver.sim.log" 2>&1
  grep -E '^(PASS|FAIL)' "$work/solver.sim.log"
  grep -q '^PASS simulation' "$work/solver.sim.log" || echo "FAIL solver_simulation: see $work/solver.sim.log"
  python3 dv/unit/solver/solver_vectors.py check "$work/vectors" 2>&1
}

# The regression cases, JOBS at a time, each compared with the model
run_regress() {
  local cases=${REGRESS_CASES:-$(python3 dv/unit/regress/regress_ref.py list)} name
  # shellcheck disable=SC2086
  python3 dv/unit/regress/regress_ref.py gen $cases --dir "$work" --seed 1 >"$work/vectors.log" 2>&1 ||
    echo "FAIL regress_vectors: see $work/vectors.log"
  for name in $cases; do
    while [ "$(jobs -rp | wc -l)" -ge "${JOBS:-2}" ]; do
      wait -n || true
    done
    (
      timeout 7200 "$bench" +case="$work/$name" "${seed_args[@]}" >"$work/$name.sim.log" 2>&1 ||
        echo "FAIL $name: simulation stopped, see $work/$name.sim.log"
      grep '^FAIL' "$work/$name.sim.log" | head -n 5
      python3 dv/unit/regress/regress_ref.py check "$name" --dir "$work" --seed 1 2>&1
    ) >"$work/$name.out" &
  done
  wait
  for name in $cases; do
    cat "$work/$name.out"
    grep -q "^PASS $name:" "$work/$name.out" || echo "FAIL $name: no result line"
  done
}

$unit_runner >"$work/unit.log" 2>&1 || true
check "unit test on the netlist" "$work/unit.log"

# -----------------------------------------------------------------------------
# Reset from unknown state in Icarus
# -----------------------------------------------------------------------------
# Timing checks are off because the netlist carries no delays, so every
# register starts at X and only reset brings it to a value.
if ! iverilog -g2012 -gno-specify -Wno-timescale -o "$work/reset.vvp" -s "$reset_top" \
  "${cells[@]}" "$work/netlist.v" "${sram_models[@]}" "${shell[@]}" "${reset_bench[@]}" \
  >"$work/reset_build.log" 2>&1; then
  grep -v 'sorry: ifnone' "$work/reset_build.log" | tail -n 20
  echo "FAIL: $design reset check build, see $work/reset_build.log"
  exit 1
fi
timeout 1800 vvp -n "$work/reset.vvp" >"$work/reset.log" 2>&1 || true
check "reset from unknown state" "$work/reset.log"
