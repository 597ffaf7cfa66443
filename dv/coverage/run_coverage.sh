#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh : instrumented unit and top-level runs, coverage
# =============================================================================
set -u
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp

out=${COVERAGE_BUILD:-build/coverage}
jobs=${JOBS:-$(nproc 2>/dev/null || echo 4)}
report=${COVERAGE_REPORT:-1}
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
# shellcheck source=dv/coverage/build_list.sh
source "$here/build_list.sh"
declare -A entry
builds=()
read_build_list "$here/builds.txt" || fail "$build_list_error"

# BUILDS names a subset to run, for a partial run without the report
if [ -n "${BUILDS:-}" ]; then
  selected=()
  for name in "${builds[@]}"; do
    [[ " $BUILDS " == *" $name "* ]] && selected+=("$name")
  done
  [ ${#selected[@]} -gt 0 ] || fail "BUILDS names no build of $here/builds.txt: $BUILDS"
  builds=("${selected[@]}")
  report=0
fi
for name in "${builds[@]}"; do
  [ -n "${entry[$name,top]}" ] && [ -n "${entry[$name,runs]:-}" ] && [ -n "${entry[$name,pass]:-}" ] ||
    fail "build $name in $here/builds.txt needs a top module, runs and a pass rule"
done

# -----------------------------------------------------------------------------
# Run lists
# -----------------------------------------------------------------------------
# A case named in the skip list runs and is reported, but adds no coverage
declare -A skipped known items all_runs
read_list skipped "$here/skipped_cases.txt"
lists_ok=1
for name in "${builds[@]}"; do
  mkdir -p "$out/$name"
  BUILD=$out/$name
  eval "RUNS=\"${entry[$name,runs]}\"" 2>>"$BUILD/runs.log" || lists_ok=0
  entry[$name,list]=$RUNS
  for ITEM in $RUNS; do
    all_runs[$(basename "$ITEM" .json)]=1
    items[$name]+="$ITEM "
  done
  [ -n "${items[$name]:-}" ] || { lists_ok=0; echo "no runs listed" >>"$BUILD/runs.log"; }
  if [ -n "${entry[$name,known]:-}" ]; then
    eval "read_list known ${entry[$name,known]}"
  fi
done
stale_skips=()
for name in "${!skipped[@]}"; do
  [ -n "${all_runs[$name]:-}" ] || stale_skips+=("$name")
done

# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
# Builds on a few threads run at a lower priority, so the top-level build
# that the longest runs wait for gets the cores first
build() {
  local name=$1 dir=$out/$1 threads=${entry[$1,threads]:-2} priority=5
  [ "$threads" = all ] && threads=$jobs && priority=0
  eval "local sources=(${entry[$name,sources]:-})"
  if nice -n "$priority" verilator --binary --timing --assert -Wno-fatal -j "$threads" --coverage-line --coverage-user \
    --top-module "${entry[$name,top]}" -Mdir "$dir/obj" -o sim "${sources[@]}" >"$dir/build.log" 2>&1; then
    echo "PASS" >"$dir/build_result.tmp"
  else
    echo "FAIL build: verilator failed (log $dir/build.log)" >"$dir/build_result.tmp"
  fi
  mv "$dir/build_result.tmp" "$dir/build_result"
}

# Stimulus commands, then the checks that print their own PASS and FAIL lines
stimulus() {
  local name=$1 BUILD=$out/$1 RUNS=${entry[$1,list]} command status=PASS
  local log=$BUILD/stimulus.log
  while IFS= read -r command; do
    [ -z "$command" ] || (eval "$command") >>"$log" 2>&1 || status=FAIL
  done <<<"${entry[$name,stimulus]:-}"
  local number=0
  while IFS= read -r command; do
    [ -n "$command" ] || continue
    number=$((number + 1))
    (eval "$command") >"$BUILD/check_$number.log" 2>&1
    echo $? >"$BUILD/check_$number.rc"
  done <<<"${entry[$name,check]:-}"
  echo "$status" >"$BUILD/stimulus_result"
}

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
  local limit=1800
  [ -z "${entry[$name,timeout]:-}" ] || eval "limit=${entry[$name,timeout]}"
  eval "local arguments=(${entry[$name,arguments]:-})"
  local begin=$SECONDS
  timeout "$limit" "$BUILD/obj/sim" "${arguments[@]}" "+verilator+coverage+file+$DIR/coverage.dat" >"$LOG" 2>&1
  local RC=$?
  echo $((SECONDS - begin)) >"$DIR/wall"
  if [ $RC -eq 124 ]; then
    echo "FAIL no result within $limit s (log $LOG)"
  elif [ ! -s "$DIR/coverage.dat" ]; then
    echo "FAIL no coverage database (exit $RC)"
  elif (eval "${entry[$name,pass]}"); then
    echo "PASS"
  else
    echo "FAIL pass rule not met (exit $RC, log $LOG)"
  fi >"$DIR/result"
}

# -----------------------------------------------------------------------------
# Schedule
# -----------------------------------------------------------------------------
# Builds and stimulus start in file order. The runs of a build join the queue
# as soon as its build and stimulus are done, ahead of the runs of builds that
# are still waiting, so the long top-level cases are not held back.
queue=()
for name in "${builds[@]}"; do
  queue+=("build $name" "stimulus $name")
done
declare -A queued
while :; do
  for name in "${builds[@]}"; do
    [ -z "${queued[$name]:-}" ] && [ -f "$out/$name/build_result" ] && [ -f "$out/$name/stimulus_result" ] ||
      continue
    queued[$name]=1
    [ "$(cat "$out/$name/build_result")" = PASS ] || continue
    for item in ${items[$name]:-}; do
      queue+=("run $name $item")
    done
  done
  running=$(jobs -rp | wc -l)
  if [ ${#queue[@]} -eq 0 ] && [ "$running" -eq 0 ]; then
    [ ${#queued[@]} -eq ${#builds[@]} ] && break
    # A job ended without its result file, so nothing more can join
    for name in "${builds[@]}"; do
      queued[$name]=1
    done
    continue
  fi
  if [ ${#queue[@]} -eq 0 ] || [ "$running" -ge "$jobs" ]; then
    wait -n
    continue
  fi
  read -r task rest <<<"${queue[0]}"
  queue=("${queue[@]:1}")
  # shellcheck disable=SC2086
  $task $rest &
done
wait

# Final commands compare the runs of a build with each other
for name in "${builds[@]}"; do
  [ -n "${entry[$name,final]:-}" ] && [ "$(cat "$out/$name/build_result" 2>/dev/null)" = PASS ] || continue
  number=0
  while IFS= read -r command; do
    [ -n "$command" ] || continue
    number=$((number + 1))
    (BUILD=$out/$name RUNS=${entry[$name,list]} && eval "$command") >"$out/$name/final_$number.log" 2>&1
    echo $? >"$out/$name/final_$number.rc"
  done <<<"${entry[$name,final]}"
done

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
build_failures=()
stimulus_failures=()
final_failures=()
for name in "${builds[@]}"; do
  result=$(cat "$out/$name/build_result" 2>/dev/null || echo "FAIL build: no result")
  if [ "$result" != PASS ]; then
    build_failures+=("$name")
    echo "FAIL $name: ${result#FAIL }"
  fi
  [ "$(cat "$out/$name/stimulus_result" 2>/dev/null)" = PASS ] || stimulus_failures+=("$name")
  number=0
  while IFS= read -r command; do
    [ -n "$command" ] || continue
    number=$((number + 1))
    log=$out/$name/check_$number.log
    grep -E '^(PASS|FAIL) ' "$log" 2>/dev/null
    rc=$(cat "$out/$name/check_$number.rc" 2>/dev/null || echo none)
    if [ "$rc" != 0 ] && ! grep -qE '^FAIL ' "$log" 2>/dev/null; then
      echo "FAIL $name/check_$number: exit $rc (log $log)"
    elif ! grep -qE '^(PASS|FAIL) ' "$log"; then
      echo "FAIL $name/check_$number: no result lines (log $log)"
    fi
  done <<<"${entry[$name,check]:-}"
  number=0
  while IFS= read -r command; do
    [ -n "$command" ] || continue
    number=$((number + 1))
    log=$out/$name/final_$number.log
    [ -f "$log" ] || continue
    grep -E '^(PASS|FAIL) ' "$log"
    rc=$(cat "$out/$name/final_$number.rc" 2>/dev/null || echo none)
    if [ "$rc" != 0 ]; then
      grep -qE '^FAIL ' "$log" || echo "FAIL $name/final_$number: exit $rc (log $log)"
      final_failures+=("$name/final_$number")
    elif ! grep -qE '^(PASS|FAIL) ' "$log"; then
      echo "FAIL $name/final_$number: no result lines (log $log)"
      final_failures+=("$name/final_$number")
    fi
  done <<<"${entry[$name,final]:-}"
done
[ ${#stimulus_failures[@]} -eq 0 ] ||
  echo "FAIL stimulus: vector generation failed for ${stimulus_failures[*]} (stimulus.log under $out)"
[ $lists_ok -eq 1 ] || echo "FAIL run lists: a run list did not evaluate (runs.log under $out)"

run_failures=()
databases=()
passed_runs=0
for name in "${builds[@]}"; do
  [ "$(cat "$out/$name/build_result" 2>/dev/null)" = PASS ] || continue
  for item in ${items[$name]:-}; do
    RUN=$(basename "$item" .json)
    dir=$out/$name/runs/$RUN
    result=$(cat "$dir/result" 2>/dev/null || echo "FAIL no result")
    listed=
    [ -n "${entry[$name,known]:-}" ] && listed=${known[$RUN]:-}
    if [ "$result" = PASS ]; then
      [ -n "${skipped[$RUN]:-}" ] || databases+=("$dir/coverage.dat")
      if [ -n "$listed" ]; then
        echo "XPASS $name/$RUN: listed as known failing"
        run_failures+=("$name/$RUN")
      else
        echo "PASS $name/$RUN"
        passed_runs=$((passed_runs + 1))
      fi
    elif [ -n "$listed" ]; then
      # A known failing case adds no coverage
      echo "XFAIL $name/$RUN: ${result#FAIL }"
    else
      run_failures+=("$name/$RUN")
      echo "FAIL $name/$RUN: ${result#FAIL }"
    fi
  done
done
echo "$passed_runs runs passed, ${#run_failures[@]} failed"
if [ "$report" = 0 ]; then
  [ ${#run_failures[@]} -eq 0 ] && [ ${#build_failures[@]} -eq 0 ] && [ ${#stimulus_failures[@]} -eq 0 ] &&
    [ ${#final_failures[@]} -eq 0 ] && [ $lists_ok -eq 1 ]
  exit
fi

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
[ ${#stimulus_failures[@]} -gt 0 ] && reasons+=("unit vector generation failed")
[ ${#final_failures[@]} -gt 0 ] && reasons+=("final checks failed: ${final_failures[*]}")
[ $lists_ok -eq 0 ] && reasons+=("a run list did not evaluate")
[ ${#stale_skips[@]} -gt 0 ] && reasons+=("skip list names missing cases: ${stale_skips[*]}")

if [ -n "${skipped[*]:-}" ]; then
  echo
  echo "Runs left out of the coverage merge ($here/skipped_cases.txt):"
  for name in "${!skipped[@]}"; do
    printf '  %-24s %s\n' "$name" "${skipped[$name]}"
  done | sort
fi
echo
echo "Wall time $((SECONDS - start_time)) s on $jobs jobs, uncovered points in $out/gaps.txt, annotated sources in $out/annotated"
if [ ${#reasons[@]} -eq 0 ]; then
  echo "PASS coverage"
  exit 0
fi
joined=$(printf '%s; ' "${reasons[@]}")
echo "FAIL coverage: ${joined%; }"
exit 1
