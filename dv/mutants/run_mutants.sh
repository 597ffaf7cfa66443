#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : run mutation rows against copies of the RTL
# =============================================================================
set -u
self=$(realpath "$0")
cd "$(dirname "$self")/../.."
export TMPDIR=/tmp

table=dv/mutants/mutants.md
work=build/mutants
jobs=${MUTANT_JOBS:-$(nproc 2>/dev/null || echo 2)}
limit=${MUTANT_TIMEOUT:-1800}

# Copy of the sources without build output or history
make_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r rtl dv doc sw scripts Makefile "$1"/
  find "$1" -name __pycache__ -type d -prune -exec rm -rf {} +
}

# Verilator front end on the file list of the unit that a test exercises,
# or on the whole design for a top-level test
build_check() {
  local unit file
  unit=$(basename "$(dirname "$2")")
  local sources=(-f rtl/tdv_top.f)
  if [ -f "$1/rtl/$unit/$unit.f" ]; then
    sources=(rtl/common/tdv_pkg.sv)
    for file in "$1"/rtl/common/*.sv; do
      [ "${file##*/}" = tdv_pkg.sv ] || sources+=("rtl/common/${file##*/}")
    done
    sources+=(-f "rtl/$unit/$unit.f")
  fi
  (cd "$1" && verilator --lint-only -Wno-fatal -Wno-MULTITOP "${sources[@]}") >/dev/null 2>&1
}

slug() {
  echo "$1" | tr '/.' '__'
}

# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
# One baseline run of a test on unchanged sources
baseline_job() {
  local copy=$work/baseline_$(slug "$1")
  make_copy "$copy"
  if (cd "$copy" && timeout "$limit" bash "$1") >"$copy/test.log" 2>&1 && ! grep -q '^FAIL' "$copy/test.log"; then
    echo "ok"
  else
    echo "fail $copy/test.log"
  fi >"$work/results/baseline_$(slug "$1")"
}

# One mutant, with a status word and a detail in its result file
mutant_job() {
  local ident=$1 path=$3 test=$5
  local copy=$work/$ident
  local log=$copy/test.log
  make_copy "$copy"
  if [ "$(python3 dv/mutants/table.py apply "$ident" "$copy")" != applied ]; then
    echo "gone line gone from $path"
    return
  fi
  local changed
  changed=$(diff "$path" "$copy/$path" | grep -c '^>')
  if [ "$changed" != 1 ]; then
    echo "bad-apply $changed lines changed in $path instead of one"
  elif [ -f "$work/results/lint_$(slug "$test")" ] && ! build_check "$copy" "$test"; then
    echo "no-build verilator front end rejects the mutant"
  else
    (cd "$copy" && timeout "$limit" bash "$test") >"$log" 2>&1
    local rc=$?
    local detail
    detail=$(grep -m1 -E '^FAIL|^ERROR|Assertion failed|%Error' "$log" | cut -c1-120)

    # A wall-clock time-out is not a kill, the testbench watchdog is
    if [ $rc -eq 124 ]; then
      echo "timeout no result within $limit s (log $log)"
    elif grep -qE '^FAIL( [a-z_]*build:|[a-z_ ]*: build failed)|^%Error[-A-Z]*: [^ ]+:[0-9]+:[0-9]+:' "$log"; then
      echo "no-build $test does not build (log $log)"
    elif [ $rc -ne 0 ] || grep -q '^FAIL' "$log"; then
      echo "killed ${detail:-exit $rc}"
      rm -rf "$copy"
    elif grep -q '^PASS' "$log"; then
      echo "survived $test passes (log $log)"
    else
      echo "no-result $test printed no result (log $log)"
    fi
  fi
}

if [ "${1:-}" = --job ]; then
  if [ "$2" = baseline ]; then
    baseline_job "$3"
  else
    mutant_job "${@:2}" >"$work/results/$2"
  fi
  exit 0
fi

# -----------------------------------------------------------------------------
# Rows, front-end check and parallel runs
# -----------------------------------------------------------------------------
if [ $# -eq 0 ]; then
  echo "usage: run_mutants.sh UNIT... (units whose own tests pass, as named in dv/mutants/units.txt)"
  exit 2
fi
[ -f "$table" ] || { echo "FAIL mutants: $table not found"; exit 1; }
if ! problems=$(python3 dv/mutants/table.py check 2>&1); then
  echo "${problems:-table check failed}" | sed 's/^/FAIL mutants: /'
  exit 1
fi
if ! rows=$(python3 dv/mutants/table.py rows "$@" 2>&1); then
  echo "FAIL mutants: rows not read ($rows)"
  exit 1
fi
[ -n "$rows" ] || { echo "FAIL mutants: no rows for units $*"; exit 1; }
start=$(date +%s)
rm -rf "$work/results"
mkdir -p "$work/results"
tests=$(echo "$rows" | awk '{print $5}' | sort -u)

# The front-end check only decides a build when the unchanged unit passes it
make_copy "$work/lint"
for test in $tests; do
  { build_check "$work/lint" "$test" && : >"$work/results/lint_$(slug "$test")"; } &
done
wait
rm -rf "$work/lint"

# Baselines go first in the queue, so they finish before most mutants
{
  printf 'baseline %s\n' $tests
  echo "$rows"
} | xargs -P "$jobs" -L 1 bash "$self" --job

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
killed=0
waived=0
failed=0
for test in $tests; do
  read -r state detail <"$work/results/baseline_$(slug "$test")"
  if [ "$state" != ok ]; then
    echo "FAIL baseline_$(slug "$test"): $test fails on unchanged sources (log $detail)"
    failed=$((failed + 1))
  fi
done

while read -r ident unit path number test; do
  read -r state detail <"$work/results/$ident" 2>/dev/null || state=missing
  read -r base _ <"$work/results/baseline_$(slug "$test")"
  reason=
  [ "$state" = survived ] && reason=$(python3 dv/mutants/table.py waiver "$ident")
  if [ "$base" != ok ]; then
    echo "FAIL $ident: not run, $test fails without the mutant"
  elif [ "$state" = killed ]; then
    echo "PASS $ident"
    echo "  killed by $test ($detail)"
    killed=$((killed + 1))
    continue
  elif [ -n "$reason" ]; then
    echo "PASS $ident (waived: $reason)"
    waived=$((waived + 1))
    continue
  elif [ "$state" = survived ]; then
    echo "FAIL $ident: survived $test ($unit, $path:$number)"
  elif [ "$state" = missing ]; then
    echo "FAIL $ident: no result recorded"
  else
    echo "FAIL $ident: $state, $detail"
  fi
  failed=$((failed + 1))
done <<<"$rows"

echo "mutants: $killed killed, $waived waived, $failed failing, $(($(date +%s) - start)) s on $jobs jobs"
[ $failed -eq 0 ]
