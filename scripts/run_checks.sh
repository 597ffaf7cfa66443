#!/usr/bin/env bash
# =============================================================================
# run_checks.sh : run lint, elaboration and test suites, count results
# =============================================================================
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

build=${BUILD:-build}
logs=$build/logs
jobs=${JOBS:-$(nproc 2>/dev/null || echo 2)}

# A mutant row builds a whole testbench on every core, so the rows at once
# are also held to one per 3 GiB of free memory
memory=$(awk '/^MemAvailable:/ { print int($2 / 3145728) }' /proc/meminfo 2>/dev/null)
mutant_jobs=$jobs
[ "${memory:-0}" -lt "$mutant_jobs" ] && mutant_jobs=$memory
[ "$mutant_jobs" -ge 1 ] || mutant_jobs=1
limit=${SUITE_TIMEOUT:-7200}
mkdir -p "$logs"
rm -f "$logs"/*.rc "$logs"/*.wall "$logs"/*.missing
passed=0
failed=0
xfailed=0

# Record one result line
record() {
  local status=$1 name=$2 detail=${3:-}
  case $status in
    PASS) passed=$((passed + 1)) ;;
    XFAIL) xfailed=$((xfailed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  echo "$status $name${detail:+: $detail}"
}

# -----------------------------------------------------------------------------
# Suites side by side
# -----------------------------------------------------------------------------
# Every suite runs in the background with its own log and exit code file, and
# may wait for other suites by name before it starts. The formal tasks run
# first and alone with the light suites, because each has a wall-clock limit.
# The instrumented runs keep the normal priority after them, since the longest
# top-level case sets the wall time, and the mutants take the cores they leave.
suites=()
declare -A closing after priority
launch() {
  local name=$1 file=$2
  shift 2
  suites+=("$name")
  if ! command -v "$1" >/dev/null 2>&1 || [ ! -f "$file" ]; then
    echo "missing $1 $file" >"$logs/$name.missing"
    return
  fi
  rm -f "$logs/$name.missing"
  (
    for first in ${after[$name]:-}; do
      while [ ! -f "$logs/$first.rc" ] && [ ! -f "$logs/$first.missing" ]; do
        sleep 2
      done
    done
    start=$SECONDS
    nice -n "${priority[$name]:-0}" timeout "$limit" "$@" >"$logs/$name.log" 2>&1
    rc=$?
    echo "$((SECONDS - start))" >"$logs/$name.wall"
    echo "$rc" >"$logs/$name.rc"
  ) &
}

# Count the PASS, FAIL, XFAIL and XPASS lines of a finished suite. With a
# closing pattern, the log must also hold a line that matches it, so that a
# suite which stops before its report fails.
collect() {
  local name=$1
  local log=$logs/$name.log
  if [ -f "$logs/$name.missing" ]; then
    record FAIL "$name" "$(cat "$logs/$name.missing")"
    return
  fi
  local rc
  rc=$(cat "$logs/$name.rc" 2>/dev/null || echo none)
  local found=0
  while read -r status rest; do
    found=1
    case $status in
      PASS) record PASS "$name/${rest%%:*}" ;;
      XFAIL) record XFAIL "$name/${rest%%:*}" ;;
      *) record FAIL "$name/${rest%%:*}" "${rest#*:}" ;;
    esac
  done < <(grep -E '^(PASS|FAIL|XFAIL|XPASS)( |$)' "$log" | sed -E 's/^(PASS|FAIL|XFAIL|XPASS)$/\1 run/')
  if [ "$rc" = 124 ]; then
    record FAIL "$name" "stopped after $limit s (log $log)"
  elif [ -n "${closing[$name]:-}" ] && ! grep -qE "${closing[$name]}" "$log"; then
    record FAIL "$name" "no closing report line, exit $rc (log $log)"
  elif [ $found -eq 0 ]; then
    record FAIL "$name" "no result lines, exit $rc (log $log)"
  elif [ "$rc" != 0 ] && ! grep -qE '^(FAIL|XPASS)' "$log"; then
    record FAIL "$name" "exit $rc with no failing line (log $log)"
  fi
}

# Unit folders that the coverage build list does not name run their own script
declare -A listed
while read -r key name _; do
  [ "$key" = build ] && listed[$name]=1
done <dv/coverage/builds.txt
unlisted=()
for script in dv/unit/*/run.sh; do
  unit=$(basename "$(dirname "$script")")
  [ -n "${listed[unit_$unit]:-}" ] || unlisted+=("$unit")
done

# Mutant units, every unit of the unit list
mutant_units=$(awk '!/^#/ && NF >= 3 && $1 != "share" && $1 != "default" { print $1 }' dv/mutants/units.txt | sort -u)

# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------
for step in "$@"; do
  case $step in
    lint | elab | test | coverage | formal) ;;
    *) record FAIL "$step" "unknown step" ;;
  esac
done
steps=" $* "

first=
if [[ $steps == *" formal "* ]]; then
  first="formal formal_sva"
  launch formal dv/formal/run.sh dv/formal/run.sh
  launch formal_sva dv/formal/run_sva.sh env JOBS="$jobs" dv/formal/run_sva.sh
fi
# Lint closes with the signed-select check, so a lint that stops early fails
closing[lint]='^(PASS|FAIL) signed_select(:|$)'
[[ $steps == *" lint "* ]] && launch lint scripts/lint.sh scripts/lint.sh
[[ $steps == *" elab "* ]] && launch elab scripts/elab.sh scripts/elab.sh

# The unit and top-level simulations run once, instrumented, for both the
# test and the coverage step
if [[ $steps == *" test "* || $steps == *" coverage "* ]]; then
  after[sim]=$first
  if [[ $steps == *" coverage "* ]]; then
    closing[sim]='^(PASS|FAIL) coverage'
    launch sim dv/coverage/run_coverage.sh env JOBS="$jobs" dv/coverage/run_coverage.sh
  else
    closing[sim]='^[0-9]+ runs passed, [0-9]+ failed'
    launch sim dv/coverage/run_coverage.sh env JOBS="$jobs" COVERAGE_REPORT=0 dv/coverage/run_coverage.sh
  fi
fi

if [[ $steps == *" test "* ]]; then
  launch model dv/model/test_model.py python3 dv/model/test_model.py
  launch filters dv/model/check_filters.py python3 dv/model/check_filters.py
  for unit in "${unlisted[@]}"; do
    launch "unit_$unit" "dv/unit/$unit/run.sh" "dv/unit/$unit/run.sh"
  done
  after[tr_review]=sim
  launch tr_review dv/tests/run_tr_review.sh env TR_REVIEW_RUNS=build/coverage/tb_top/runs dv/tests/run_tr_review.sh
  closing[mutants]='^mutants: [0-9]+ killed, [0-9]+ waived, [0-9]+ failing'
  priority[mutants]=10
  after[mutants]=$first
  # shellcheck disable=SC2086
  launch mutants dv/mutants/run_mutants.sh env MUTANT_JOBS="${MUTANT_JOBS:-$mutant_jobs}" dv/mutants/run_mutants.sh $mutant_units
fi
wait

# -----------------------------------------------------------------------------
# Results in a fixed order
# -----------------------------------------------------------------------------
for name in lint elab model filters sim "${unlisted[@]/#/unit_}" tr_review mutants formal formal_sva; do
  [[ " ${suites[*]} " == *" $name "* ]] || continue
  collect "$name"
done
for name in "${suites[@]}"; do
  [ -f "$logs/$name.wall" ] && printf '%s %s s, ' "$name" "$(cat "$logs/$name.wall")"
done | sed 's/, $/\n/; s/^/Suite wall times: /'

if [ $xfailed -gt 0 ]; then
  echo "$xfailed known failing (listed in the README)"
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
