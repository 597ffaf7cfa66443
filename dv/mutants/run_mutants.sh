#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : run mutation rows against copies of the RTL
# =============================================================================
set -u
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp

table=dv/mutants/mutants.md
work=build/mutants

if [ $# -eq 0 ]; then
  echo "usage: run_mutants.sh UNIT... (units whose own tests pass: intake guard interp dpd regs common)"
  exit 2
fi
if [ ! -f "$table" ]; then
  echo "FAIL mutants: $table not found"
  exit 1
fi
mkdir -p "$work"

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
# Rows of the named units as id, unit, file, line, test, one per line
list_rows() {
  python3 - "$table" "$@" <<'EOF'
import re, sys
table, units = sys.argv[1], set(sys.argv[2:])
for line in open(table):
    if not re.match(r"^\| M\d+ ", line):
        continue
    cells = [c.strip() for c in re.split(r"(?<!\\)\|", line.strip())[1:-1]]
    ident, unit, location, test = cells[0], cells[1], cells[2], cells[7]
    path, number = location.rsplit(":", 1)
    if unit in units:
        print(ident, unit, path, number, test)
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

# -----------------------------------------------------------------------------
# Baselines
# -----------------------------------------------------------------------------
rows=$(list_rows "$@")
if [ -z "$rows" ]; then
  echo "FAIL mutants: no rows for units $*"
  exit 1
fi

declare -A baseline_ok
declare -A lint_ok
make_copy "$work/baseline"
for test in $(echo "$rows" | awk '{print $5}' | sort -u); do
  log="$work/baseline/$(echo "$test" | tr '/' '_').log"
  if (cd "$work/baseline" && timeout 1800 bash "$test") >"$log" 2>&1 && ! grep -q '^FAIL' "$log"; then
    baseline_ok[$test]=1
  else
    baseline_ok[$test]=0
    echo "FAIL mutants_baseline: $test fails on unchanged sources (log $log)"
  fi
  if build_check "$work/baseline" "$test"; then
    lint_ok[$test]=1
  else
    lint_ok[$test]=0
  fi
done

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
killed=0
survived=0
broken=0
skipped=0
results="$work/results.txt"
: >"$results"

while read -r ident unit path number test; do
  if [ "${baseline_ok[$test]}" != 1 ]; then
    echo "FAIL mutant_$ident: not run, $test fails without the mutant"
    echo "$ident $unit not-run" >>"$results"
    skipped=$((skipped + 1))
    continue
  fi

  copy="$work/$ident"
  make_copy "$copy"
  state=$(apply_row "$ident" "$copy")
  if [ "$state" != applied ]; then
    echo "FAIL mutant_$ident: line gone from $path, the row leaves the table"
    echo "$ident $unit gone" >>"$results"
    broken=$((broken + 1))
    continue
  fi
  changed=$(diff "$path" "$copy/$path" | grep -c '^>')
  if [ "$changed" != 1 ]; then
    echo "FAIL mutant_$ident: $changed lines changed in $path instead of one"
    echo "$ident $unit bad-apply" >>"$results"
    broken=$((broken + 1))
    continue
  fi

  if [ "${lint_ok[$test]}" = 1 ] && ! build_check "$copy" "$test"; then
    echo "FAIL mutant_$ident: does not build, the row leaves the table"
    echo "$ident $unit no-build" >>"$results"
    broken=$((broken + 1))
    continue
  fi

  log="$copy/test.log"
  (cd "$copy" && timeout 1800 bash "$test") >"$log" 2>&1
  rc=$?
  # Compile errors carry a column number, run-time assertion messages do not
  if grep -qE '^FAIL [a-z_]*build|^%Error[-A-Z]*: [^ ]+:[0-9]+:[0-9]+:' "$log"; then
    echo "FAIL mutant_$ident: does not build in $test (log $log)"
    echo "$ident $unit no-build" >>"$results"
    broken=$((broken + 1))
  elif [ $rc -ne 0 ] || grep -q '^FAIL' "$log"; then
    detail=$(grep -m1 '^FAIL' "$log" | cut -c1-100)
    [ $rc -eq 124 ] && detail="timed out"
    echo "PASS mutant_$ident: killed by $test (${detail:-exit $rc})"
    echo "$ident $unit killed" >>"$results"
    killed=$((killed + 1))
    rm -rf "$copy"
  elif grep -q '^PASS' "$log"; then
    echo "FAIL mutant_$ident: survived $test ($unit, $path:$number)"
    echo "$ident $unit survived" >>"$results"
    survived=$((survived + 1))
  else
    echo "FAIL mutant_$ident: $test gave no result lines (log $log)"
    echo "$ident $unit no-result" >>"$results"
    broken=$((broken + 1))
  fi
done <<<"$rows"

echo "mutants: $killed killed, $survived survived, $broken not usable, $skipped not run"
[ $survived -eq 0 ] && [ $broken -eq 0 ] && [ $skipped -eq 0 ]
