#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh : line, branch and cover point coverage of the RTL
# =============================================================================
set -u
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp

out=${COVERAGE_BUILD:-build/coverage}
jobs=${JOBS:-$(nproc 2>/dev/null || echo 4)}
threshold=${COVERAGE_MIN:-90}
exclusions=dv/coverage/exclusions.txt
skipped_list=dv/coverage/skipped_cases.txt
known_missed_list=dv/coverage/known_missed.txt
known_list=${KNOWN_FAILING:-dv/tests/known_failing.txt}
sim_timeout=${SIM_TIMEOUT:-1800}
start_time=$SECONDS

rm -rf "$out"
mkdir -p "$out"

# Limit background jobs to the slot count
wait_slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# Options and testbench sources follow each suite's own run script, with
# coverage added.
# Writes "PASS" or "FAIL reason" to the build folder's result file.
build() {
  local name=$1 top=$2
  shift 2
  local dir=$out/$name
  mkdir -p "$dir"
  if verilator --binary --timing --assert -Wno-fatal -j "${threads:-2}" \
    --coverage-line --coverage-user \
    --top-module "$top" -Mdir "$dir/obj" -o sim "$@" >"$dir/build.log" 2>&1; then
    echo "PASS" >"$dir/build_result"
  else
    echo "FAIL build: verilator failed (log $dir/build.log)" >"$dir/build_result"
  fi
}

x_random=(--x-assign unique --x-initial unique)

# Unit builds take the shared modules from the top file list, so a module added
# there reaches every unit without an edit here.
mapfile -t common < <(grep '^rtl/common/' rtl/tdv_top.f)

# The top build is the longest, so it starts first and compiles on every slot
wait_slot
threads=$jobs build tb_top tdv_tb_top --timescale 1ns/1ps "${x_random[@]}" \
  -f rtl/tdv_top.f -f dv/tb/tb.f dv/coverage/cover_points.sv dv/coverage/cover_points_adapt.sv &
wait_slot
build unit_intake tb_intake --timescale 1ns/1ps "${x_random[@]}" \
  "${common[@]}" -f rtl/intake/intake.f \
  dv/unit/intake/tb_intake.sv &
wait_slot
build unit_guard tb_guard dv/unit/guard/waivers.vlt \
  "${common[@]}" -f rtl/guard/guard.f dv/unit/guard/tb_guard.sv &
wait_slot
build unit_interp tb_tdv_interp "${x_random[@]}" -O2 \
  "${common[@]}" -f rtl/interp/interp.f dv/unit/interp/tb_tdv_interp.sv &
wait_slot
build unit_regs tdv_regs_tb --timescale 1ns/1ps "${x_random[@]}" \
  "${common[@]}" -f rtl/regs/regs.f \
  dv/tb/tdv_tb_pkg.sv dv/tb/tdv_tb_apb_master.sv dv/unit/regs/tdv_regs_tb.sv &
wait_slot
build unit_dpd_smoke tdv_dpd_smoke_tb \
  "${common[@]}" -f rtl/dpd/dpd.f \
  dv/unit/dpd_smoke/tdv_dpd_smoke_tb.sv &
wait_slot
build unit_dpd tb_tdv_dpd --timescale 1ns/1ps "${x_random[@]}" \
  "${common[@]}" -f rtl/dpd/dpd.f \
  dv/unit/dpd/tb_tdv_dpd.sv &
wait_slot
build unit_tr tb_tr --timescale 1ns/1ps scripts/lint_waivers.vlt \
  "${common[@]}" -f rtl/tr/tr.f dv/unit/tr/tb_tr.sv &
wait_slot
build unit_align tb_align --timescale 1ns/1ps "${x_random[@]}" scripts/lint_waivers.vlt \
  "${common[@]}" -f rtl/align/align.f dv/unit/align/tb_align.sv &
wait_slot
build unit_regress tb_tdv_regress --timescale 1ns/1ps "${x_random[@]}" \
  "${common[@]}" -f rtl/regress/regress.f dv/unit/regress/tb_tdv_regress.sv &
wait_slot
build unit_solver tb_solver --timescale 1ns/1ps "${x_random[@]}" scripts/lint_waivers.vlt \
  "${common[@]}" -f rtl/solver/solver.f dv/unit/solver/tb_solver.sv &
wait_slot
build unit_adapt tdv_adapt_tb --timescale 1ns/1ps "${x_random[@]}" \
  "${common[@]}" -f rtl/adapt/adapt.f dv/unit/adapt/tdv_adapt_tb.sv \
  dv/coverage/cover_points_adapt.sv &
wait

build_failures=()
for result in "$out"/*/build_result; do
  name=$(basename "$(dirname "$result")")
  if [ "$(cat "$result")" != "PASS" ]; then
    build_failures+=("$name")
    echo "FAIL $name: $(sed 's/^FAIL //' "$result")"
  fi
done

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# Each run writes its coverage database and a "PASS" or "FAIL reason" result,
# with the pass rule of the suite that owns the test.
finish_run() {
  local dir=$1 rc=$2 passed=$3 reason=$4
  if [ ! -s "$dir/coverage.dat" ]; then
    echo "FAIL no coverage database (exit $rc)" >"$dir/result"
  elif [ "$passed" = 1 ]; then
    echo "PASS" >"$dir/result"
  else
    echo "FAIL $reason (exit $rc, log $dir/sim.log)" >"$dir/result"
  fi
}

coverage_file() {
  echo "+verilator+coverage+file+$1/coverage.dat"
}

run_top_case() {
  local case_file=$1 loop_checks=$2
  local name
  name=$(basename "$case_file" .json)
  local dir=$out/tb_top/runs/$name
  mkdir -p "$dir"
  if ! python3 dv/model/gen_vectors.py "$case_file" "$dir" >"$dir/gen.log" 2>&1; then
    echo "FAIL vector generation (log $dir/gen.log)" >"$dir/result"
    return
  fi
  local seed
  seed=$(awk '$1 == "seed" { print $2 }' "$dir/config.txt")
  timeout "$sim_timeout" "$out/tb_top/obj/sim" +run_dir="$dir" \
    +verilator+rand+reset+2 +verilator+seed+"${seed:-1}" \
    +verilator+error+limit+1000000 "$(coverage_file "$dir")" >"$dir/sim.log" 2>&1
  local rc=$?
  python3 dv/model/check_top.py "$dir" >"$dir/check.log" 2>&1
  local check_rc=$?
  if [ "$loop_checks" = 1 ]; then
    python3 dv/model/check_adapt.py "$dir" >"$dir/adapt.log" 2>&1 || check_rc=1
  fi
  local passed=0
  if grep -qx 'TB_RESULT PASS' "$dir/sim.log" && ! grep -q 'Assertion failed' "$dir/sim.log" &&
    [ $check_rc -eq 0 ]; then
    passed=1
  fi
  finish_run "$dir" $rc $passed "testbench, assertion or checker failure"
}

run_unit() {
  local name=$1 run=$2
  shift 2
  local dir=$out/$name/runs/$run
  mkdir -p "$dir"
  timeout "$sim_timeout" "$out/$name/obj/sim" "$@" "$(coverage_file "$dir")" >"$dir/sim.log" 2>&1
  local rc=$?
  local passed=0
  case $name in
    unit_intake | unit_guard)
      [ $rc -eq 0 ] && grep -qx 'PASS' "$dir/sim.log" && passed=1
      ;;
    unit_interp)
      [ $rc -eq 0 ] && grep -q "^PASS interp_sim_seed$run" "$dir/sim.log" && passed=1
      ;;
    unit_regs)
      [ $rc -eq 0 ] && ! grep -q '^FAIL' "$dir/sim.log" && grep -q '^PASS' "$dir/sim.log" && passed=1
      ;;
    unit_dpd_smoke)
      grep -q '^PASS dpd_smoke' "$dir/sim.log" &&
        ! grep -qiE '^(FAIL|%Error|\[.*\] %Error)|Assertion failed' "$dir/sim.log" && passed=1
      ;;
    unit_dpd)
      [ $rc -eq 0 ] && python3 dv/unit/dpd/dpd_vectors.py check "$run" --dir "$out/unit_dpd" \
        >"$dir/check.log" 2>&1 && passed=1
      ;;
    unit_tr)
      [ $rc -eq 0 ] && grep -q '^PASS: ' "$dir/sim.log" && ! grep -q '^FAIL' "$dir/sim.log" && passed=1
      ;;
    unit_align)
      [ $rc -eq 0 ] && grep -q '^PASS run' "$dir/sim.log" && ! grep -q '^FAIL' "$dir/sim.log" && passed=1
      ;;
    unit_regress)
      [ $rc -eq 0 ] && ! grep -q '^FAIL' "$dir/sim.log" &&
        python3 dv/unit/regress/regress_ref.py check "$run" --dir "$out/unit_regress/vectors" \
          --seed "$regress_seed" >"$dir/check.log" 2>&1 && passed=1
      ;;
    unit_solver)
      [ $rc -eq 0 ] && grep -q '^PASS simulation' "$dir/sim.log" &&
        python3 dv/unit/solver/solver_vectors.py check "$out/unit_solver/vectors" \
          >"$dir/check.log" 2>&1 && ! grep -q '^FAIL' "$dir/check.log" && passed=1
      ;;
    unit_adapt)
      [ $rc -eq 0 ] && grep -q '^PASS' "$dir/sim.log" && ! grep -q '^FAIL' "$dir/sim.log" && passed=1
      ;;
  esac
  finish_run "$dir" $rc $passed "unit test failure"
}

built() {
  [ "$(cat "$out/$1/build_result")" = "PASS" ]
}

# Stimulus of the units that generate it ahead of simulation
interp_seeds="11 12"
dpd_tests="bitexact corners timeout nmse"
tr_seed=1
align_seed=1
regress_seed=1
solver_seed=1
stimulus_ok=1
for seed in $interp_seeds; do
  python3 dv/unit/interp/interp_model.py --seed "$seed" --out "$out/unit_interp/vectors_$seed" \
    >"$out/unit_interp/model_$seed.log" 2>&1 || stimulus_ok=0
done
# shellcheck disable=SC2086
python3 dv/unit/dpd/dpd_vectors.py gen $dpd_tests --dir "$out/unit_dpd" \
  >"$out/unit_dpd/vectors.log" 2>&1 || stimulus_ok=0
python3 dv/unit/tr/tr_vectors.py "$out/unit_tr/vectors" "$tr_seed" \
  >"$out/unit_tr/vectors.log" 2>&1 || stimulus_ok=0
python3 rtl/align/gen_recip_seed.py --check >"$out/unit_align/seed_check.log" 2>&1 || stimulus_ok=0
python3 dv/unit/align/align_vectors.py "$out/unit_align/vectors" "$align_seed" \
  >"$out/unit_align/vectors.log" 2>&1 || stimulus_ok=0
regress_cases=$(python3 dv/unit/regress/regress_ref.py list 2>"$out/unit_regress/list.log") || stimulus_ok=0
mkdir -p "$out/unit_regress/vectors"
# shellcheck disable=SC2086
python3 dv/unit/regress/regress_ref.py gen $regress_cases --dir "$out/unit_regress/vectors" \
  --seed "$regress_seed" >"$out/unit_regress/vectors.log" 2>&1 || stimulus_ok=0
python3 -c "import scipy" >"$out/unit_solver/vectors.log" 2>&1 &&
  python3 dv/unit/solver/solver_vectors.py gen "$out/unit_solver/vectors" "$solver_seed" \
    >>"$out/unit_solver/vectors.log" 2>&1 || stimulus_ok=0
if [ $stimulus_ok -eq 0 ]; then
  echo "FAIL stimulus: unit vector generation failed (vectors.log and model logs under $out/unit_*)"
fi

# Top-level cases. The closed-loop cases named in the skip list are left out
# here and still run in the test step.
declare -A skipped known
while read -r name reason; do
  [ -z "$name" ] || [ "${name:0:1}" = "#" ] && continue
  skipped[$name]=$reason
done <"$skipped_list"
if [ -f "$known_list" ]; then
  while read -r name _; do
    [ -n "$name" ] && [ "${name:0:1}" != "#" ] && known[$name]=1
  done <"$known_list"
fi
top_cases=()
for case_file in dv/tests/cases/*.json dv/tests/cases/loop/*.json; do
  [ -f "$case_file" ] || continue
  name=$(basename "$case_file" .json)
  [ -n "${skipped[$name]:-}" ] || top_cases+=("$case_file")
done
stale_skips=()
for name in "${!skipped[@]}"; do
  [ -f "dv/tests/cases/$name.json" ] || [ -f "dv/tests/cases/loop/$name.json" ] || stale_skips+=("$name")
done

# Long runs first, so that they do not set the wall time at the end
if built unit_solver; then
  wait_slot
  run_unit unit_solver "seed$solver_seed" +VECTORS="$out/unit_solver/vectors" \
    +verilator+rand+reset+2 +verilator+seed+"$solver_seed" &
fi
if built tb_top; then
  for case_file in "${top_cases[@]}"; do
    wait_slot
    loop_checks=0
    [[ $case_file == */loop/* ]] && loop_checks=1
    run_top_case "$case_file" $loop_checks &
  done
fi
if built unit_intake; then
  wait_slot
  run_unit unit_intake seed7 +verilator+rand+reset+2 +verilator+seed+7 &
fi
if built unit_guard; then
  wait_slot
  run_unit unit_guard default &
fi
if built unit_interp; then
  for seed in $interp_seeds; do
    wait_slot
    run_unit unit_interp "$seed" +vectors="$out/unit_interp/vectors_$seed" +seed="$seed" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 &
  done
fi
if built unit_regs; then
  wait_slot
  run_unit unit_regs seed7 +verilator+rand+reset+2 +verilator+seed+7 &
fi
if built unit_dpd_smoke; then
  wait_slot
  run_unit unit_dpd_smoke default &
fi
if built unit_dpd; then
  for test in $dpd_tests; do
    wait_slot
    run_unit unit_dpd "$test" +plan="$out/unit_dpd/$test.plan" +log="$out/unit_dpd/$test.log" \
      +verilator+rand+reset+2 +verilator+seed+1 &
  done
fi
if built unit_tr; then
  wait_slot
  run_unit unit_tr "seed$tr_seed" +VECTORS="$out/unit_tr/vectors" &
fi
if built unit_align; then
  wait_slot
  run_unit unit_align "seed$align_seed" +VECTORS="$out/unit_align/vectors" \
    +verilator+rand+reset+2 +verilator+seed+"$align_seed" &
fi
if built unit_regress; then
  for name in $regress_cases; do
    wait_slot
    run_unit unit_regress "$name" +case="$out/unit_regress/vectors/$name" \
      +verilator+rand+reset+2 +verilator+seed+"$regress_seed" &
  done
fi
if built unit_adapt; then
  wait_slot
  run_unit unit_adapt seed11 +verilator+rand+reset+2 +verilator+seed+11 &
fi
wait

run_failures=()
databases=()
for result in "$out"/*/runs/*/result; do
  dir=$(dirname "$result")
  run=${dir#"$out"/}
  run=${run/\/runs\//\/}
  if [ "$(cat "$result")" = "PASS" ]; then
    databases+=("$dir/coverage.dat")
  elif [[ $run == tb_top/* ]] && [ -n "${known[${run#tb_top/}]:-}" ]; then
    # A known failing case is reported by the test step and adds no coverage
    echo "XFAIL $run: $(sed 's/^FAIL //' "$result")"
  else
    run_failures+=("$run")
    echo "FAIL $run: $(sed 's/^FAIL //' "$result")"
  fi
done
echo "${#databases[@]} runs passed, ${#run_failures[@]} failed"

# -----------------------------------------------------------------------------
# Merge and annotate
# -----------------------------------------------------------------------------
# Only passing runs count towards coverage.
if [ ${#databases[@]} -eq 0 ]; then
  echo "FAIL coverage: no passing run"
  exit 1
fi
if ! verilator_coverage --write "$out/merged.dat" "${databases[@]}" >"$out/merge.log" 2>&1 ||
  ! verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >>"$out/merge.log" 2>&1; then
  echo "FAIL coverage: verilator_coverage failed (log $out/merge.log)"
  exit 1
fi
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  >"$out/annotate.log" 2>&1 || echo "annotated report failed (log $out/annotate.log)"

# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
# Each marker is looked up in the current source and written out as the lines
# it covers, one "file line" pair a line. Problems go to exclusion_errors.txt.
awk -v lines_out="$out/excluded_lines.txt" -v ranges_out="$out/excluded_ranges.txt" \
  -v errors_out="$out/exclusion_errors.txt" '
  function problem(text) {
    printf "%s: %s\n", entry, text > errors_out
    errors++
  }

  function mark(first, last, n) {
    printf "%s:%d-%d %s\n", file, first, last, marker > ranges_out
    for (n = first; n <= last; n++) printf "%s %d\n", file, n > lines_out
    found++
  }

  # `ifndef SYNTHESIS blocks, through the matching `endif
  function mark_assertions(n, depth, first) {
    depth = 0
    for (n = 1; n <= size; n++) {
      if (depth == 0) {
        if (source[n] ~ /^[[:space:]]*`ifndef[[:space:]]+SYNTHESIS([[:space:]]|$)/) {
          first = n
          depth = 1
        }
        continue
      }
      if (source[n] ~ /^[[:space:]]*`if(n?def)[[:space:]]/) depth++
      if (source[n] ~ /^[[:space:]]*`endif/ && --depth == 0) mark(first, n)
    }
  }

  # The `ifdef NAME branch, ending before its `else, `elsif or `endif
  function mark_ifdef(name, n, depth, first) {
    depth = 0
    for (n = 1; n <= size; n++) {
      if (depth == 0) {
        if (source[n] ~ ("^[[:space:]]*`ifdef[[:space:]]+" name "([[:space:]]|$)")) {
          first = n
          depth = 1
        }
        continue
      }
      if (source[n] ~ /^[[:space:]]*`if(n?def)[[:space:]]/) depth++
      if (depth == 1 && source[n] ~ /^[[:space:]]*`(else|elsif)/) {
        mark(first, n)
        depth = 0
      } else if (source[n] ~ /^[[:space:]]*`endif/ && --depth == 0) {
        mark(first, n)
      }
    }
  }

  function mark_function(name, n, first) {
    first = 0
    for (n = 1; n <= size; n++) {
      if (!first && source[n] ~ ("^[[:space:]]*function[[:space:]].*[^A-Za-z0-9_]" name "[[:space:]]*\\(")) {
        first = n
      } else if (first && source[n] ~ /^[[:space:]]*endfunction/) {
        mark(first, n)
        first = 0
      }
    }
  }

  function mark_text(text, after, n, hits, first) {
    hits = 0
    for (n = 1; n <= size; n++) {
      if (index(source[n], text)) {
        hits++
        first = n
      }
    }
    if (hits > 1) {
      problem(sprintf("text found on %d lines", hits))
      found = -1
    } else if (hits == 1) {
      mark(first, first + after)
    }
  }

  /^[[:space:]]*(#|$)/ { next }

  {
    entries++
    entry = $0
    sub(/[[:space:]]+$/, "", entry)
    file = $1
    if (match($0, /^[^[:space:]]+[[:space:]]+text:"[^"]*"\+[0-9]+/)) {
      marker = substr($0, 1, RLENGTH)
      sub(/^[^[:space:]]+[[:space:]]+/, "", marker)
      reason = substr($0, RLENGTH + 1)
    } else {
      marker = $2
      reason = $0
      sub(/^[[:space:]]*[^[:space:]]+[[:space:]]+[^[:space:]]+/, "", reason)
    }
    gsub(/^[[:space:]]+|[[:space:]]+$/, "", reason)
    if (reason == "") problem("no reason")

    size = 0
    delete source
    while ((status = (getline text < file)) > 0) source[++size] = text
    close(file)
    if (status < 0) {
      problem("missing file")
      next
    }

    found = 0
    if (marker == "assertions") {
      mark_assertions()
    } else if (marker ~ /^ifdef:/) {
      mark_ifdef(substr(marker, 7))
    } else if (marker ~ /^function:/) {
      mark_function(substr(marker, 10))
    } else if (marker ~ /^text:"/) {
      split(marker, part, "\"")
      mark_text(part[2], substr(part[3], 2) + 0)
    } else {
      problem("unknown marker")
      next
    }
    if (found == 0) problem("marker not found")
  }

  END {
    printf "" > lines_out
    printf "" > ranges_out
    printf "" > errors_out
  }
' "$exclusions"
exclusion_entries=$(grep -cvE '^[[:space:]]*(#|$)' "$exclusions")

# -----------------------------------------------------------------------------
# Line and branch totals for rtl/
# -----------------------------------------------------------------------------
# Lines are the DA records of the lcov report. Branches are the if, else and
# conditional points of the database plus its case items, each named by file,
# line, column and kind. A point counts as hit when any instance in any build
# hit it, and excluded lines drop out of both the hit and the total counts.
tr '\001\002' '|=' <"$out/merged.dat" |
  sed -nE "s/^C '\|f=(rtl\/[^|]*)\|l=([0-9]+)\|n=([0-9]+)\|t=(branch\|[^|]*\|o=[a-z_]+|line\|[^|]*\|o=case)\|.*' ([0-9]+)$/\1 \2 \3 \4 \5/p" |
  sed -E 's/ (branch|line)\|page=[^|]*\|o=/ /' >"$out/branches.txt"

awk -v threshold="$threshold" -v report="$out/summary.txt" -v gaps="$out/gaps.txt" \
  -v exclusions="$out/excluded_lines.txt" -v branch_list="$out/branches.txt" \
  -v count="$exclusion_entries" '
  function percent(hit, total) {
    return total == 0 ? 100 : 100 * hit / total
  }

  FILENAME == exclusions {
    excluded[$1, $2] = 1
    next
  }

  FILENAME == branch_list {
    key = $1 SUBSEP $2 SUBSEP $3 SUBSEP $4
    if (($1, $2) in excluded) { skipped_branches[key] = 1; next }
    files[$1] = 1
    branches[key] = 1
    if ($5 > 0) branch_hit[key] = 1
    next
  }

  /^SF:/ { file = substr($0, 4); next }
  file !~ /^rtl\// { next }
  /^DA:/ {
    split(substr($0, 4), field, ",")
    key = file SUBSEP field[1]
    if ((file, field[1]) in excluded) { skipped_lines[key] = 1; next }
    files[file] = 1
    lines[key] = 1
    if (field[2] > 0) line_hit[key] = 1
  }

  END {
    for (key in lines) {
      split(key, part, SUBSEP)
      line_total[part[1]]++
      all_lines++
      if (key in line_hit) { line_count[part[1]]++; all_line_hit++ }
    }
    for (key in branches) {
      split(key, part, SUBSEP)
      branch_total[part[1]]++
      all_branches++
      if (key in branch_hit) { branch_count[part[1]]++; all_branch_hit++ }
    }

    printf "%-34s %15s %15s\n", "File", "Lines", "Branches" > report
    close(report)
    for (name in files) {
      printf "%-34s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%\n", name,
        line_count[name], line_total[name], percent(line_count[name], line_total[name]),
        branch_count[name], branch_total[name],
        percent(branch_count[name], branch_total[name]) | "sort >> " report
    }
    close("sort >> " report)
    line_pct = percent(all_line_hit, all_lines)
    branch_pct = percent(all_branch_hit, all_branches)
    printf "%-34s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%\n", "Total",
      all_line_hit, all_lines, line_pct, all_branch_hit, all_branches, branch_pct >> report
    printf "Excluded: %d lines and %d branches under %d entries\n",
      length(skipped_lines), length(skipped_branches), count >> report
    close(report)

    sorter = "sort -t: -k1,1 -k2n > " gaps
    for (key in lines) {
      if (key in line_hit) continue
      split(key, part, SUBSEP)
      printf "%s:%d line\n", part[1], part[2] | sorter
    }
    for (key in branches) {
      if (key in branch_hit) continue
      split(key, part, SUBSEP)
      printf "%s:%d branch %s (column %d)\n", part[1], part[2], part[4], part[3] | sorter
    }
    close(sorter)

    status = ""
    if (line_pct < threshold) status = status sprintf("; lines %.1f%% below %d%%", line_pct, threshold)
    if (branch_pct < threshold) status = status sprintf("; branches %.1f%% below %d%%", branch_pct, threshold)
    if (status != "") print substr(status, 3)
  }
' "$out/excluded_lines.txt" "$out/branches.txt" "$out/merged.info" >"$out/line_status.txt"
cat "$out/summary.txt"
if [ -s "$out/exclusion_errors.txt" ]; then
  echo
  echo "Exclusions not resolved:"
  sed 's/^/  /' "$out/exclusion_errors.txt"
fi

# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------
tr '\001\002' '|=' <"$out/merged.dat" |
  sed -nE "s/^C '.*\|page=v_user\/tdv_cover_points[a-z_]*\|o=([A-Za-z0-9_]+)\|.*' ([0-9]+)$/\1 \2/p" |
  sort -k1,1 | awk '{ hits[$1] += $2 } END { for (name in hits) print name, hits[name] }' |
  sort >"$out/cover_points.txt"
# A point in the known list that is missed is reported as known failing, and
# one that is hit fails the run until its entry is removed.
declare -A known_missed
while read -r name reason; do
  [ -z "$name" ] || [ "${name:0:1}" = "#" ] && continue
  known_missed[$name]=$reason
done <"$known_missed_list"
echo
echo "Cover points:"
missed=()
known_notes=()
while read -r name hits; do
  if [ "$hits" -gt 0 ]; then
    printf '  %-26s %8d\n' "$name" "$hits"
    [ -n "${known_missed[$name]:-}" ] && missed+=("$name (hit, still in the known list)")
  else
    printf '  %-26s %8s\n' "$name" "missed"
    if [ -n "${known_missed[$name]:-}" ]; then
      known_notes+=("XFAIL cover_point/$name: ${known_missed[$name]}")
    else
      missed+=("$name")
    fi
  fi
done <"$out/cover_points.txt"
for name in "${!known_missed[@]}"; do
  grep -q "^$name " "$out/cover_points.txt" || missed+=("$name (in the known list, no such point)")
done

# -----------------------------------------------------------------------------
# Result
# -----------------------------------------------------------------------------
reasons=()
[ -s "$out/line_status.txt" ] && reasons+=("$(cat "$out/line_status.txt")")
[ -s "$out/exclusion_errors.txt" ] &&
  reasons+=("$(wc -l <"$out/exclusion_errors.txt") exclusions not resolved")
[ ! -s "$out/cover_points.txt" ] && reasons+=("no cover points in the database")
[ ${#missed[@]} -gt 0 ] && reasons+=("cover points missed: ${missed[*]}")
[ ${#build_failures[@]} -gt 0 ] && reasons+=("builds failed: ${build_failures[*]}")
[ ${#run_failures[@]} -gt 0 ] && reasons+=("runs failed: ${run_failures[*]}")
[ $stimulus_ok -eq 0 ] && reasons+=("unit vector generation failed")
[ ${#stale_skips[@]} -gt 0 ] && reasons+=("skip list names missing cases: ${stale_skips[*]}")

echo
echo "Top-level cases left out (dv/coverage/skipped_cases.txt):"
for name in "${!skipped[@]}"; do
  printf '  %-24s %s\n' "$name" "${skipped[$name]}"
done | sort

echo
for note in "${known_notes[@]}"; do
  echo "$note"
done
echo "Wall time $((SECONDS - start_time)) s, uncovered points in $out/gaps.txt, annotated sources in $out/annotated"
if [ ${#reasons[@]} -eq 0 ]; then
  echo "PASS coverage"
  exit 0
fi
joined=$(printf '%s; ' "${reasons[@]}")
echo "FAIL coverage: ${joined%; }"
exit 1
