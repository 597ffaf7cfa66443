#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh : line, branch and cover point coverage of the RTL
# =============================================================================
set -u
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp

out=${COVERAGE_BUILD:-build/coverage}
jobs=${JOBS:-$(nproc 2>/dev/null || echo 4)}
sim_timeout=${SIM_TIMEOUT:-1800}
here=dv/coverage
start_time=$SECONDS
rm -rf "$out"
mkdir -p "$out"

# Variables of the build list
X_RANDOM="--x-assign unique --x-initial unique"
COMMON=$(grep '^rtl/common/' rtl/tdv_top.f | tr '\n' ' ')
KNOWN_FAILING=${KNOWN_FAILING:-dv/tests/known_failing.txt}

fail() {
  echo "FAIL coverage: $*"
  exit 1
}

wait_slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

# Name, reason pairs of a list file into an associative array
read_list() {
  local -n list=$1
  local name reason
  [ -r "$2" ] || fail "$2 not found"
  while read -r name reason; do
    [ -z "$name" ] || [ "${name:0:1}" = "#" ] && continue
    [ -n "$reason" ] || fail "$2 names $name without a reason"
    list[$name]=$reason
  done <"$2"
}

# -----------------------------------------------------------------------------
# Build list
# -----------------------------------------------------------------------------
declare -A entry
builds=()
name=
[ -f "$here/builds.txt" ] || fail "$here/builds.txt not found"
while read -r key value; do
  case $key in
    '' | '#'*) ;;
    build)
      read -r name top <<<"$value"
      builds+=("$name")
      entry[$name,top]=$top
      ;;
    stimulus)
      entry[$name,$key]+="$value"$'\n'
      ;;
    threads | sources | runs | prepare | arguments | pass | known)
      [ -n "$name" ] || fail "entry before the first build in $here/builds.txt: $key $value"
      entry[$name,$key]="${entry[$name,$key]:+${entry[$name,$key]} }$value"
      ;;
    *) fail "unparsed line in $here/builds.txt: $key $value" ;;
  esac
done <"$here/builds.txt"
for name in "${builds[@]}"; do
  [ -n "${entry[$name,top]}" ] && [ -n "${entry[$name,runs]:-}" ] && [ -n "${entry[$name,pass]:-}" ] ||
    fail "build $name in $here/builds.txt needs a top module, runs and a pass rule"
done

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
build() {
  local name=$1 dir=$out/$1 threads=${entry[$1,threads]:-2}
  [ "$threads" = all ] && threads=$jobs
  mkdir -p "$dir"
  eval "local sources=(${entry[$name,sources]:-})"
  if verilator --binary --timing --assert -Wno-fatal -j "$threads" --coverage-line --coverage-user \
    --top-module "${entry[$name,top]}" -Mdir "$dir/obj" -o sim "${sources[@]}" >"$dir/build.log" 2>&1; then
    echo "PASS" >"$dir/build_result"
  else
    echo "FAIL build: verilator failed (log $dir/build.log)" >"$dir/build_result"
  fi
}

for name in "${builds[@]}"; do
  wait_slot
  build "$name" &
done
wait

build_failures=()
for name in "${builds[@]}"; do
  if [ "$(cat "$out/$name/build_result")" != "PASS" ]; then
    build_failures+=("$name")
    echo "FAIL $name: $(sed 's/^FAIL //' "$out/$name/build_result")"
  fi
done

# -----------------------------------------------------------------------------
# Stimulus and run lists
# -----------------------------------------------------------------------------
# A case named in the skip list is left out here and still runs in the test step
declare -A skipped known
read_list skipped "$here/skipped_cases.txt"
declare -A items all_runs
stimulus_ok=1
for name in "${builds[@]}"; do
  BUILD=$out/$name
  log=$BUILD/stimulus.log
  eval "RUNS=\"${entry[$name,runs]}\"" 2>>"$log" || stimulus_ok=0
  while IFS= read -r command; do
    [ -z "$command" ] || (eval "$command") >>"$log" 2>&1 || stimulus_ok=0
  done <<<"${entry[$name,stimulus]:-}"
  for ITEM in $RUNS; do
    all_runs[$(basename "$ITEM" .json)]=1
    [ -n "${skipped[$(basename "$ITEM" .json)]:-}" ] || items[$name]+="$ITEM "
  done
  if [ -n "${entry[$name,known]:-}" ]; then
    eval "read_list known ${entry[$name,known]}"
  fi
done
[ $stimulus_ok -eq 1 ] || echo "FAIL stimulus: unit vector generation failed (stimulus.log under $out/unit_*)"
stale_skips=()
for name in "${!skipped[@]}"; do
  [ -n "${all_runs[$name]:-}" ] || stale_skips+=("$name")
done

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# Each run writes its coverage database and a "PASS" or "FAIL reason" result
run() {
  local name=$1 ITEM=$2
  local BUILD=$out/$1 RUN
  RUN=$(basename "$ITEM" .json)
  local DIR=$BUILD/runs/$RUN
  local LOG=$DIR/sim.log
  mkdir -p "$DIR"
  if [ -n "${entry[$name,prepare]:-}" ] && ! (eval "${entry[$name,prepare]}") >"$DIR/prepare.log" 2>&1; then
    echo "FAIL run preparation (log $DIR/prepare.log)" >"$DIR/result"
    return
  fi
  eval "local arguments=(${entry[$name,arguments]:-})"
  timeout "$sim_timeout" "$BUILD/obj/sim" "${arguments[@]}" "+verilator+coverage+file+$DIR/coverage.dat" >"$LOG" 2>&1
  local RC=$?
  if [ ! -s "$DIR/coverage.dat" ]; then
    echo "FAIL no coverage database (exit $RC)"
  elif (eval "${entry[$name,pass]}"); then
    echo "PASS"
  else
    echo "FAIL pass rule not met (exit $RC, log $LOG)"
  fi >"$DIR/result"
}

for name in "${builds[@]}"; do
  [ "$(cat "$out/$name/build_result")" = "PASS" ] || continue
  for item in ${items[$name]:-}; do
    wait_slot
    run "$name" "$item" &
  done
done
wait

run_failures=()
databases=()
for result in "$out"/*/runs/*/result; do
  [ -f "$result" ] || continue
  dir=$(dirname "$result")
  run=${dir#"$out"/}
  run=${run/\/runs\//\/}
  if [ "$(cat "$result")" = "PASS" ]; then
    databases+=("$dir/coverage.dat")
  elif [ -n "${entry[${run%%/*},known]:-}" ] && [ -n "${known[${run#*/}]:-}" ]; then
    # A known failing case is reported by the test step and adds no coverage
    echo "XFAIL $run: $(sed 's/^FAIL //' "$result")"
  else
    run_failures+=("$run")
    echo "FAIL $run: $(sed 's/^FAIL //' "$result")"
  fi
done
echo "${#databases[@]} runs passed, ${#run_failures[@]} failed"

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
# Only passing runs count towards coverage
[ ${#databases[@]} -gt 0 ] || fail "no passing run"
if ! verilator_coverage --write "$out/merged.dat" "${databases[@]}" >"$out/merge.log" 2>&1 ||
  ! verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >>"$out/merge.log" 2>&1; then
  fail "verilator_coverage failed (log $out/merge.log)"
fi
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  >"$out/annotate.log" 2>&1 || echo "annotated report failed (log $out/annotate.log)"

reasons=()
if python3 "$here/coverage_report.py" "$out" "${COVERAGE_MIN:-90}"; then
  mapfile -t reasons <"$out/reasons.txt"
else
  reasons+=("coverage report failed")
fi
[ ${#build_failures[@]} -gt 0 ] && reasons+=("builds failed: ${build_failures[*]}")
[ ${#run_failures[@]} -gt 0 ] && reasons+=("runs failed: ${run_failures[*]}")
[ $stimulus_ok -eq 0 ] && reasons+=("unit vector generation failed")
[ ${#stale_skips[@]} -gt 0 ] && reasons+=("skip list names missing cases: ${stale_skips[*]}")

echo
echo "Top-level cases left out ($here/skipped_cases.txt):"
for name in "${!skipped[@]}"; do
  printf '  %-24s %s\n' "$name" "${skipped[$name]}"
done | sort
echo
echo "Wall time $((SECONDS - start_time)) s, uncovered points in $out/gaps.txt, annotated sources in $out/annotated"
if [ ${#reasons[@]} -eq 0 ]; then
  echo "PASS coverage"
  exit 0
fi
joined=$(printf '%s; ' "${reasons[@]}")
echo "FAIL coverage: ${joined%; }"
exit 1
