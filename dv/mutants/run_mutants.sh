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
jobs=${MUTANT_JOBS:-6}
limit=${MUTANT_TIMEOUT:-1200}

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
# Rows of the named units as id, unit, file, line, test, one per line.
# MUTANT_IDS (for example "M31 M32") keeps only the rows named there.
list_rows() {
  python3 - "$table" "$@" <<'EOF'
import os, re, sys
table, units = sys.argv[1], set(sys.argv[2:])
only = set(os.environ.get("MUTANT_IDS", "").split())
for line in open(table):
    if not re.match(r"^\| M\d+ ", line):
        continue
    cells = [c.strip() for c in re.split(r"(?<!\\)\|", line.strip())[1:-1]]
    ident, unit, location, test = cells[0], cells[1], cells[2], cells[7]
    path, number = location.rsplit(":", 1)
    if unit in units and (not only or ident in only):
        print(ident, unit, path, number, test)
EOF
}

# Waiver reason of one row, empty unless its result cell starts with waived
waiver() {
  python3 - "$table" "$1" <<'EOF'
import re, sys
table, ident = sys.argv[1:]
for line in open(table):
    cells = [c.strip() for c in re.split(r"(?<!\\)\|", line.strip())[1:-1]]
    if cells and cells[0] == ident and len(cells) > 8:
        match = re.match(r"^waived:\s*(.+)$", cells[8])
        if match:
            print(match.group(1).strip())
EOF
}

# Copy of the sources without build output or history
make_copy() {
  local dest=$1
  rm -rf "$dest"
  mkdir -p "$dest"
  cp -r rtl dv scripts Makefile "$dest"/
  find "$dest" -name __pycache__ -type d -prune -exec rm -rf {} +
}

# Apply one row to a copy; prints applied, or gone when the old text is missing
apply_row() {
  python3 - "$table" "$1" "$2" <<'EOF'
import re, sys
table, ident, root = sys.argv[1:]
for line in open(table):
    cells = [c.strip() for c in re.split(r"(?<!\\)\|", line.strip())[1:-1]]
    if cells and cells[0] == ident:
        break
else:
    sys.exit(f"row {ident} not in the table")

def code(text):
    return text.strip().strip("`").replace("\\|", "|")

path, number = cells[2].rsplit(":", 1)
old, new = code(cells[5]), code(cells[6])
lines = open(f"{root}/{path}").read().split("\n")
hits = [k for k, text in enumerate(lines) if text.split("//")[0].strip() == old]
if not hits:
    print("gone")
    sys.exit(0)

# The nearest copy of the old text to the drawn line number
k = min(hits, key=lambda h: abs(h + 1 - int(number)))
indent = lines[k][: len(lines[k]) - len(lines[k].lstrip())]
lines[k] = indent + new
open(f"{root}/{path}", "w").write("\n".join(lines))
print("applied")
EOF
}

# Front-end build of the unit that a test exercises, inside a copy
build_check() {
  local root=$1 test=$2
  local unit
  unit=$(basename "$(dirname "$test")")
  local common=(rtl/common/tdv_pkg.sv)
  local file
  for file in "$root"/rtl/common/*.sv; do
    [ "$(basename "$file")" = tdv_pkg.sv ] || common+=("rtl/common/$(basename "$file")")
  done
  (cd "$root" && verilator --lint-only -Wno-fatal -Wno-MULTITOP "${common[@]}" \
    -f "rtl/$unit/$unit.f") >/dev/null 2>&1
}

# Name of a test for file names
slug() {
  echo "$1" | tr '/.' '__'
}

# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
# One baseline run of a test on unchanged sources
baseline_job() {
  local test=$1
  local copy="$work/baseline_$(slug "$test")"
  local result="$work/results/baseline_$(slug "$test")"
  make_copy "$copy"
  if (cd "$copy" && timeout "$limit" bash "$test") >"$copy/test.log" 2>&1 &&
    ! grep -q '^FAIL' "$copy/test.log"; then
    echo "ok" >"$result"
  else
    echo "fail $copy/test.log" >"$result"
  fi
}

# One mutant, with a status word and a detail in its result file
mutant_job() {
  local ident=$1 path=$3 test=$5
  local copy="$work/$ident"
  local result="$work/results/$ident"
  make_copy "$copy"

  if [ "$(apply_row "$ident" "$copy")" != applied ]; then
    echo "gone line gone from $path" >"$result"
    return
  fi
  local changed
  changed=$(diff "$path" "$copy/$path" | grep -c '^>')
  if [ "$changed" != 1 ]; then
    echo "bad-apply $changed lines changed in $path instead of one" >"$result"
    return
  fi

  if [ -f "$work/results/lint_$(slug "$test")" ] && ! build_check "$copy" "$test"; then
    echo "no-build verilator front end rejects the mutant" >"$result"
    return
  fi

  local log="$copy/test.log"
  (cd "$copy" && timeout "$limit" bash "$test") >"$log" 2>&1
  local rc=$?
  local detail
  detail=$(grep -m1 -E '^FAIL|^ERROR|Assertion failed|%Error' "$log" | cut -c1-120)

  # A wall-clock time-out is not a kill, the testbench watchdog is
  if [ $rc -eq 124 ]; then
    echo "timeout no result within $limit s (log $log)" >"$result"
  elif grep -qE '^FAIL( [a-z_]*build:|[a-z_ ]*: build failed)|^%Error[-A-Z]*: [^ ]+:[0-9]+:[0-9]+:' "$log"; then
    echo "no-build $test does not build (log $log)" >"$result"
  elif [ $rc -ne 0 ] || grep -q '^FAIL' "$log"; then
    echo "killed ${detail:-exit $rc}" >"$result"
    rm -rf "$copy"
  elif grep -q '^PASS' "$log"; then
    echo "survived $test passes (log $log)" >"$result"
  else
    echo "no-result $test printed no result (log $log)" >"$result"
  fi
}

if [ "${1:-}" = --job ]; then
  shift
  case $1 in
    baseline) baseline_job "$2" ;;
    *) mutant_job "$@" ;;
  esac
  exit 0
fi

# -----------------------------------------------------------------------------
# Rows and front-end baselines
# -----------------------------------------------------------------------------
if [ $# -eq 0 ]; then
  echo "usage: run_mutants.sh UNIT... (units whose own tests pass: intake guard interp dpd regs common tr)"
  exit 2
fi
if [ ! -f "$table" ]; then
  echo "FAIL mutants: $table not found"
  exit 1
fi
rows=$(list_rows "$@")
if [ -z "$rows" ]; then
  echo "FAIL mutants: no rows for units $*"
  exit 1
fi

start=$(date +%s)
rm -rf "$work/results"
mkdir -p "$work/results"
tests=$(echo "$rows" | awk '{print $5}' | sort -u)

# The lint check only decides a build when the unchanged unit passes it
make_copy "$work/lint"
for test in $tests; do
  if build_check "$work/lint" "$test"; then
    : >"$work/results/lint_$(slug "$test")"
  fi
done
rm -rf "$work/lint"

# -----------------------------------------------------------------------------
# Parallel runs
# -----------------------------------------------------------------------------
# Baselines go first in the queue, so they finish before most mutants
{
  for test in $tests; do
    echo "baseline $test"
  done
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
  result="$work/results/$ident"
  read -r state detail <"$result" 2>/dev/null || state=missing
  read -r base _ <"$work/results/baseline_$(slug "$test")"
  if [ "$base" != ok ]; then
    echo "FAIL $ident: not run, $test fails without the mutant"
    failed=$((failed + 1))
    continue
  fi
  case $state in
    killed)
      echo "PASS $ident"
      echo "  killed by $test ($detail)"
      killed=$((killed + 1))
      ;;
    survived)
      reason=$(waiver "$ident")
      if [ -n "$reason" ]; then
        echo "PASS $ident (waived: $reason)"
        waived=$((waived + 1))
      else
        echo "FAIL $ident: survived $test ($unit, $path:$number)"
        failed=$((failed + 1))
      fi
      ;;
    missing)
      echo "FAIL $ident: no result recorded"
      failed=$((failed + 1))
      ;;
    *)
      echo "FAIL $ident: $state, $detail"
      failed=$((failed + 1))
      ;;
  esac
done <<<"$rows"

echo "mutants: $killed killed, $waived waived, $failed failing, $(($(date +%s) - start)) s on $jobs jobs"
[ $failed -eq 0 ]
