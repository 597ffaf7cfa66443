#!/usr/bin/env bash
# =============================================================================
# run_checks.sh : run lint, elaboration and test suites, count results
# =============================================================================
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

build=${BUILD:-build}
mkdir -p "$build/logs"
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

# Run a suite script and count its PASS, FAIL, XFAIL and XPASS lines. With
# closing set, the log must also hold a line that matches it, so that a suite
# which stops before its report fails.
run_suite() {
  local name=$1
  shift
  local log="$build/logs/$name.log"
  if ! command -v "$1" >/dev/null 2>&1 || { [ "${2:-}" != "" ] && [[ $2 == *.py ]] && [ ! -f "$2" ]; }; then
    record FAIL "$name" "missing $1 ${2:-}"
    return
  fi
  timeout 3600 "$@" >"$log" 2>&1
  local rc=$?
  local found=0
  while read -r status rest; do
    found=1
    case $status in
      PASS) record PASS "$name/${rest%%:*}" ;;
      XFAIL) record XFAIL "$name/${rest%%:*}" ;;
      *) record FAIL "$name/${rest%%:*}" "${rest#*:}" ;;
    esac
  done < <(grep -E '^(PASS|FAIL|XFAIL|XPASS)( |$)' "$log" | sed -E 's/^(PASS|FAIL|XFAIL|XPASS)$/\1 run/')
  if [ -n "${closing:-}" ] && ! grep -qE "$closing" "$log"; then
    record FAIL "$name" "no closing report line, exit $rc (log $log)"
  elif [ $found -eq 0 ]; then
    record FAIL "$name" "no result lines, exit $rc (log $log)"
  elif [ $rc -ne 0 ] && ! grep -qE '^(FAIL|XPASS)' "$log"; then
    record FAIL "$name" "exit $rc with no failing line (log $log)"
  fi
}

for step in "$@"; do
  case $step in
    lint)
      run_suite lint scripts/lint.sh
      ;;
    elab)
      run_suite elab scripts/elab.sh
      ;;
    test)
      run_suite model python3 dv/model/test_model.py
      run_suite filters python3 dv/model/check_filters.py
      for unit in intake guard interp regs dpd_smoke tr solver align adapt regress; do
        run_suite "unit_$unit" "dv/unit/$unit/run.sh"
      done
      run_suite dpd dv/unit/dpd/run.sh
      run_suite top dv/tests/run_top.sh
      run_suite loop dv/tests/run_loop.sh
      run_suite tr_review env TR_REVIEW_RUNS=build/tb_top/runs dv/tests/run_tr_review.sh
      closing='^mutants: [0-9]+ killed, [0-9]+ waived, [0-9]+ failing' \
        run_suite mutants dv/mutants/run_mutants.sh intake guard interp dpd regs common tr adapt align regress solver top
      ;;
    coverage)
      closing='^(PASS|FAIL) coverage' run_suite coverage dv/coverage/run_coverage.sh
      ;;
    formal)
      run_suite formal dv/formal/run.sh
      run_suite formal_sva dv/formal/run_sva.sh
      ;;
    *)
      record FAIL "$step" "unknown step"
      ;;
  esac
done

if [ $xfailed -gt 0 ]; then
  echo "$xfailed known failing (listed in the README)"
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
