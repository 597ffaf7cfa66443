#!/usr/bin/env bash
# =============================================================================
# equiv.sh : sequential equivalence of one unit against a base commit
# =============================================================================
set -u
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp

design=${DESIGN:-tdv_adapt}
base=${EQUIV_BASE:-HEAD}
gate_rev=${EQUIV_GATE:-}
limit=${EQUIV_TIMEOUT:-3600}
depth=${EQUIV_DEPTH:-20}
seq=${EQUIV_SEQ:-6}
wrappers=${EQUIV_BLACKBOX:-tdv_ram_1p tdv_ram_2p}
here=$PWD/dv/formal
work=$PWD/${BUILD:-build}/equiv/$design
rm -rf "$work"
mkdir -p "$work"

# One closing line, and a non-zero exit for anything but a proof
finish() {
  echo "$1 $design: $2"
  [ "$1" = PASS ]
  exit $?
}

# -----------------------------------------------------------------------------
# Sources of both sides
# -----------------------------------------------------------------------------
# The gold is a commit. The gate is the working tree, or a commit when
# EQUIV_GATE names one.
export_tree() {
  local rev=$1 dir=$2
  mkdir -p "$dir"
  if [ -n "$rev" ]; then
    git archive "$rev" rtl syn/unit_files.sh | tar -x -C "$dir"
  else
    tar -c rtl syn/unit_files.sh | tar -x -C "$dir"
  fi
}

gold_id=$(git rev-parse --short "$base^{commit}" 2>/dev/null) || finish FAIL "no commit $base"
if [ -n "$gate_rev" ]; then
  gate_id=$(git rev-parse --short "$gate_rev^{commit}" 2>/dev/null) || finish FAIL "no commit $gate_rev"
else
  gate_id="working tree at $(git rev-parse --short HEAD)"
  [ -n "$(git status --porcelain -- rtl)" ] && gate_id="$gate_id with changes"
fi
export_tree "$base" "$work/gold/tree" || finish FAIL "cannot export $base"
export_tree "$gate_rev" "$work/gate/tree" || finish FAIL "cannot export the gate"
echo "gold $gold_id, gate $gate_id"

# -----------------------------------------------------------------------------
# Each side flattened, wrappers kept as black boxes
# -----------------------------------------------------------------------------
# Every wrapper instance is cut out with expose -evert, so its inputs become
# outputs of the unit and its outputs become inputs shared by both sides.
blackbox_flags=""
blackbox_types=""
for wrapper in $wrappers; do
  blackbox_flags="$blackbox_flags --blackboxed-module $wrapper"
  blackbox_types="$blackbox_types t:$wrapper"
done

for side in gold gate; do
  files=$("$work/$side/tree/syn/unit_files.sh" "$design" | tr '\n' ' ')
  cat >"$work/$side/read.ys" <<EOF
read_slang -D SYNTHESIS --no-implicit-memories $blackbox_flags $files --top $design
hierarchy -top $design
proc
flatten
chformal -remove
opt_clean
tee -q -o $work/${side}_check.txt check
write_json $work/${side}_pre.json
${blackbox_types:+expose -evert $blackbox_types}
async2sync
opt_clean
rename $design $side
write_rtlil $work/$side.il
write_json $work/$side.json
EOF
  (cd "$work/$side" && nice -n 10 timeout "$limit" yosys -q -l read.log read.ys >/dev/null 2>&1) ||
    finish FAIL "cannot read the $side, see $work/$side/read.log"

  # A net with no driver would be free on one side only, so it is named here
  undriven=$(grep -o "Wire [^ ]* is used but has no driver" "$work/${side}_check.txt" | awk '{ print $2 }' | sort -u)
  if [ -n "$undriven" ]; then
    echo "$undriven" | sed "s/^/undriven in the $side: /"
    finish FAIL "the $side has nets with no driver"
  fi
done

# -----------------------------------------------------------------------------
# Ports, wrappers and registers paired
# -----------------------------------------------------------------------------
python3 "$here/equiv_match.py" "$design" "$work/gold" "$work/gate" "$wrappers" "$work" >"$work/match.log" 2>&1
status=$?
if [ $status -ne 0 ]; then
  cat "$work/match.log"
  finish FAIL "ports or wrappers differ"
fi
cat "$work/match.txt" | grep -v '^  '
unmatched=$(awk '/^names unmatched/ { sum += $4 } END { print sum + 0 }' "$work/match.txt")

# -----------------------------------------------------------------------------
# One-step proof over the matched registers
# -----------------------------------------------------------------------------
# The gate registers are renamed to the gold names where they moved. Only
# ports and registers are matched, because a combinational net can keep its
# name and change its meaning when the cut moves. Logic that is the same on
# both sides is merged first (opt_merge), which proves most points at once.
# Registers with no reset are taken to start equal on both sides.
cat >"$work/simple.ys" <<EOF
read_rtlil $work/gold.il
read_rtlil $work/gate.il
script $work/rename.ys
equiv_make -blacklist $work/blacklist.txt gold gate equiv
hierarchy -top equiv
opt_merge
opt_clean
equiv_simple
write_rtlil $work/simple.il
tee -o $work/simple.txt equiv_status
EOF
start=$SECONDS
(cd "$work" && nice -n 10 timeout "$limit" yosys -q -l simple.log simple.ys >/dev/null 2>&1)
simple_rc=$?
simple_time=$((SECONDS - start))

counts() {
  grep -a -m1 -o 'Of those cells [0-9]* are proven and [0-9]* are unproven' "$1" 2>/dev/null |
    awk '{ print $4 " proven, " $8 " open" }'
}
open_points() {
  grep -a 'Unproven \$equiv' "$1" 2>/dev/null | sed 's/.*: *\\//; s/_gold .*//; s/ *\[[0-9]*\]$//' | sort | uniq -c |
    awk '{ print "open " $2 " (" $1 " bits)" }'
}
[ $simple_rc -eq 124 ] && finish FAIL "the one-step proof timed out after $limit s"
[ -s "$work/simple.txt" ] || finish FAIL "the one-step proof did not run, see $work/simple.log"
simple=$(counts "$work/simple.txt")
echo "one step: $simple, ${simple_time} s"
if [[ $simple == *" 0 open" ]]; then
  finish PASS "equivalent to $gold_id, $unmatched unmatched register names, one-step proof in ${simple_time} s"
fi
open_points "$work/simple.txt" | head -n 20

# -----------------------------------------------------------------------------
# Open points from reset
# -----------------------------------------------------------------------------
# The open points are compared from reset, with the proven points shared by
# both sides. The first point to differ is a real difference, so a failure
# here comes with a trace.
cat >"$work/miter.ys" <<EOF
read_rtlil $work/simple.il
equiv_miter -trigger -cmp miter equiv
hierarchy -top miter
equiv_remove -gold miter
opt_clean
write_rtlil $work/miter.il
write_json $work/miter.json
EOF
(cd "$work" && nice -n 10 timeout "$limit" yosys -q -l miter.log miter.ys >/dev/null 2>&1) ||
  finish FAIL "cannot build the miter, see $work/miter.log"
python3 "$here/equiv_match.py" harness "$work/miter.json" "$work/equiv_open.sv" ||
  finish FAIL "cannot write the harness"

# The bounded run (abc bmc3) looks for a difference and is the base case of
# the induction that follows.
run_open() {
  cat >"$work/equiv_open.sby" <<EOF
[options]
mode bmc
depth $depth

[engines]
abc bmc3

[script]
read_rtlil miter.il
read_verilog -formal -sv equiv_open.sv
hierarchy -top equiv_open
prep -top equiv_open

[files]
$work/miter.il
$work/equiv_open.sv
EOF
  (cd "$work" && nice -n 10 timeout "$limit" sby -f equiv_open.sby >open.log 2>&1)
  run_rc=$?
  run_status=$(awk '{ print $1 }' "$work/equiv_open/status" 2>/dev/null)
  [ $run_rc -eq 124 ] && run_status=TIMEOUT
  trace=$(ls "$work"/equiv_open/engine_0/trace*.vcd 2>/dev/null | head -n 1)
}

report_trace() {
  python3 "$here/equiv_match.py" trace "$trace"
  echo "trace $trace"
  finish FAIL "the gate differs from $gold_id, found in $((SECONDS - start_all)) s"
}

start_all=$((SECONDS - simple_time))
start=$SECONDS
run_open
[ "$run_status" = FAIL ] && [ -n "$trace" ] && report_trace
[ "$run_status" = PASS ] || finish FAIL "undecided, the bounded run ended ${run_status:-with no status}, see $work/open.log"
echo "bounded: no difference in $depth cycles from reset, $((SECONDS - start)) s"

# -----------------------------------------------------------------------------
# Induction over the open points
# -----------------------------------------------------------------------------
# Each open point is proven to hold once every point has held for $seq
# cycles, which the bounded run shows from reset.
[ "$depth" -ge "$seq" ] || finish FAIL "the bounded run of $depth cycles is shorter than the induction of $seq"
cat >"$work/induct.ys" <<EOF
read_rtlil $work/simple.il
equiv_induct -seq $seq
tee -o $work/induct.txt equiv_status
equiv_status -assert
EOF
start=$SECONDS
(cd "$work" && nice -n 10 timeout "$limit" yosys -q -l induct.log induct.ys >/dev/null 2>&1)
induct_rc=$?
if [ $induct_rc -eq 124 ]; then
  finish FAIL "undecided, the induction timed out after $limit s"
elif [ ! -s "$work/induct.txt" ]; then
  finish FAIL "undecided, the induction did not run, see $work/induct.log"
elif [ $induct_rc -ne 0 ]; then
  open_points "$work/induct.txt" | head -n 20
  finish FAIL "undecided, induction of $seq cycles left $(counts "$work/induct.txt" | sed 's/.*, //') points, no difference in $depth cycles"
fi
finish PASS "equivalent to $gold_id, $unmatched unmatched register names, proof in $((SECONDS - start_all)) s"
