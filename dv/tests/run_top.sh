#!/usr/bin/env bash
# =============================================================================
# run_top.sh : build the top-level testbench and run every case
# =============================================================================
set -u
cd "$(dirname "$0")/../.."
export TMPDIR=${TMPDIR:-/tmp}

build=${TOP_BUILD:-build/tb_top}
known_list=${KNOWN_FAILING:-dv/tests/known_failing.txt}
jobs=${JOBS:-$(nproc 2>/dev/null || echo 2)}

# A gate-level run gives its own file list, with one unit's netlist in place
# of its RTL, and its own compiler flags.
filelist=${TOP_FILELIST:-rtl/tdv_top.f}
read -r -a extra_flags <<<"${TOP_VFLAGS:-}"

# The closed-loop suite has its own cases, run folder and time limit, and
# each case also goes through the loop checker
suite=${SUITE:-top}
if [ "$suite" = loop ]; then
  cases_dir=dv/tests/cases/loop
  runs=$build/loop_runs
  # A long case takes several hours on a loaded host. The testbench watchdog
  # counts cycles, so a hang still ends the run.
  sim_timeout=${SIM_TIMEOUT:-43200}
  loop_checker=1
else
  cases_dir=dv/tests/cases
  runs=$build/runs
  sim_timeout=${SIM_TIMEOUT:-1800}
  loop_checker=0
fi

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
mkdir -p "$runs"
if ! verilator --binary --timing --assert \
  --timescale 1ns/1ps --x-assign unique --x-initial unique -Wno-fatal \
  "${extra_flags[@]}" -f "$filelist" -f dv/tb/tb.f --top-module tdv_tb_top \
  -Mdir "$build/obj" -o tb_top -j "$jobs" >"$build/build.log" 2>&1; then
  echo "FAIL build: verilator failed (log $build/build.log)"
  echo "0 passed, 1 failed"
  exit 1
fi
simulator=$build/obj/tb_top

# -----------------------------------------------------------------------------
# Case list
# -----------------------------------------------------------------------------
cases=()
if [ $# -gt 0 ]; then
  for name in "$@"; do
    if [[ $name == *.json ]] && [ -f "$name" ]; then
      cases+=("$name")
    else
      cases+=("$cases_dir/${name%.json}.json")
    fi
  done
else
  # Cases marked long run only with LOOP_LONG=1
  for case_file in "$cases_dir"/*.json; do
    if [ "${LOOP_LONG:-0}" = 1 ] || ! grep -q '"long": *true' "$case_file"; then
      cases+=("$case_file")
    fi
  done
fi

declare -A known
if [ -f "$known_list" ]; then
  while read -r name _; do
    [ -n "$name" ] && [ "${name:0:1}" != "#" ] && known[$name]=1
  done <"$known_list"
fi

# -----------------------------------------------------------------------------
# One case
# -----------------------------------------------------------------------------
# Writes "PASS" or "FAIL reason" to the run folder's result file and the
# simulation wall time to its wall file.
run_case() {
  local case_file=$1
  local name
  name=$(basename "$case_file" .json)
  local run_dir=$runs/$name
  rm -rf "$run_dir"
  mkdir -p "$run_dir"

  if [ ! -f "$case_file" ]; then
    echo "FAIL no case file $case_file" >"$run_dir/result"
    return
  fi
  cp "$case_file" "$run_dir/case.json"
  if ! python3 dv/model/gen_vectors.py "$case_file" "$run_dir" >"$run_dir/gen.log" 2>&1; then
    echo "FAIL vector generation: $(tail -n 1 "$run_dir/gen.log")" >"$run_dir/result"
    return
  fi

  local seed start
  seed=$(awk '$1 == "seed" { print $2 }' "$run_dir/config.txt")
  start=$SECONDS
  # Keep running past a design assertion so that the checker still sees the
  # whole run. Every failure is reported from the log below.
  timeout "$sim_timeout" "$simulator" +run_dir="$run_dir" \
    +verilator+rand+reset+2 +verilator+seed+"${seed:-1}" \
    +verilator+error+limit+1000000 >"$run_dir/sim.log" 2>&1
  local sim_rc=$?
  echo $((SECONDS - start)) >"$run_dir/wall"
  local tb_line
  tb_line=$(grep -m 1 '^TB_RESULT' "$run_dir/sim.log")

  python3 dv/model/check_top.py "$run_dir" >"$run_dir/check.log" 2>&1
  local check_rc=$?
  local check_line
  check_line=$(grep -E '^(PASS|FAIL) ' "$run_dir/check.log" | tail -n 1)

  local assert_count assert_first
  assert_count=$(grep -c 'Assertion failed' "$run_dir/sim.log")
  assert_first=$(grep -m 1 'Assertion failed' "$run_dir/sim.log" | sed -E 's/^.*Assertion failed in ([^:]*):.*$/\1/')

  local reasons=()
  if [ -z "$tb_line" ]; then
    reasons+=("simulation ended without a result (exit $sim_rc, log $run_dir/sim.log)")
  elif [ "$tb_line" != "TB_RESULT PASS" ]; then
    reasons+=("testbench: ${tb_line#TB_RESULT FAIL }")
  fi
  if [ "$assert_count" -gt 0 ]; then
    reasons+=("design assertion $assert_first failed ($assert_count failures in all)")
  fi
  if [ $check_rc -ne 0 ]; then
    if [ -n "$check_line" ]; then
      reasons+=("checker: ${check_line#FAIL $name: }")
    else
      reasons+=("checker exit $check_rc: $(tail -n 1 "$run_dir/check.log")")
    fi
  fi
  if [ $loop_checker = 1 ]; then
    python3 dv/model/check_adapt.py "$run_dir" >"$run_dir/adapt.log" 2>&1
    local adapt_rc=$?
    local adapt_line
    adapt_line=$(grep -E '^(PASS|FAIL) ' "$run_dir/adapt.log" | tail -n 1)
    if [ $adapt_rc -ne 0 ]; then
      if [ -n "$adapt_line" ]; then
        reasons+=("loop checker: ${adapt_line#FAIL $name: }")
      else
        reasons+=("loop checker exit $adapt_rc: $(tail -n 1 "$run_dir/adapt.log")")
      fi
    fi
  fi

  if [ ${#reasons[@]} -eq 0 ]; then
    echo "PASS" >"$run_dir/result"
  else
    local joined
    joined=$(printf '%s; ' "${reasons[@]}")
    echo "FAIL ${joined%; }" >"$run_dir/result"
  fi
}

# -----------------------------------------------------------------------------
# Run in parallel, report in case order
# -----------------------------------------------------------------------------
for case_file in "${cases[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_case "$case_file" &
done
wait

passed=0
failed=0
xfailed=0
for case_file in "${cases[@]}"; do
  name=$(basename "$case_file" .json)
  if [ $loop_checker = 1 ]; then
    grep -hE '^(FIGURE|ALIGN|NMSE|KNOTS|FLOAT|ROUND|AMPCOPY|SCATTER|MARGIN|CLOSING)' "$runs/$name/adapt.log" 2>/dev/null | sed "s/^/  $name /"
    echo "  $name simulation wall time $(cat "$runs/$name/wall" 2>/dev/null || echo -) s"
  fi
  result=$(cat "$runs/$name/result" 2>/dev/null || echo "FAIL no result")
  if [ "$result" = "PASS" ]; then
    if [ -n "${known[$name]:-}" ]; then
      echo "XPASS $name"
      failed=$((failed + 1))
    else
      echo "PASS $name"
      passed=$((passed + 1))
    fi
  else
    reason=${result#FAIL }
    if [ -n "${known[$name]:-}" ]; then
      echo "XFAIL $name: $reason"
      xfailed=$((xfailed + 1))
    else
      echo "FAIL $name: $reason"
      failed=$((failed + 1))
    fi
  fi
done

if [ $xfailed -gt 0 ]; then
  echo "$xfailed known failing"
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
