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
seq=${EQUIV_SEQ:-4}
depth=${EQUIV_DEPTH:-24}
limit=${EQUIV_TIMEOUT:-3600}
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
# Proof over the matched registers
# -----------------------------------------------------------------------------
# The gate registers are renamed to the gold names where they moved. Only
# ports and registers are matched, because a combinational net can keep its
# name and change its meaning when the cut moves. Logic that is the same on
# both sides is merged first (opt_merge), which proves most points at once.
# Registers with no reset are taken to start equal on both sides.
cat >"$work/induct.ys" <<EOF
read_rtlil $work/gold.il
read_rtlil $work/gate.il
script $work/rename.ys
equiv_make -blacklist $work/blacklist.txt gold gate equiv
hierarchy -top equiv
opt_merge
opt_clean
equiv_simple
tee -o $work/simple.txt equiv_status
write_rtlil $work/simple.il
equiv_induct -seq $seq
tee -o $work/induct.txt equiv_status
equiv_status -assert
EOF
start=$SECONDS
(cd "$work" && nice -n 10 timeout "$limit" yosys -q -l induct.log induct.ys >/dev/null 2>&1)
induct_rc=$?
induct_time=$((SECONDS - start))

counts() {
  grep -a -m1 -o 'Of those cells [0-9]* are proven and [0-9]* are unproven' "$1" 2>/dev/null |
    awk '{ print $4 " proven, " $8 " open" }'
}
simple=$(counts "$work/simple.txt")
grep -a 'Unproven \$equiv' "$work/induct.txt" 2>/dev/null | sed 's/.*: *//' >"$work/unproven.txt"
if [ $induct_rc -eq 124 ]; then
  induct="timed out after $limit s"
elif [ -s "$work/induct.txt" ]; then
  [ $induct_rc -eq 0 ] && verdict=proven || verdict="not proven"
  induct="$verdict in ${induct_time} s, one step $simple, induction of $seq steps $(counts "$work/induct.txt")"
else
  induct="did not run, exit $induct_rc, see $work/induct.log"
fi
echo "proof: $induct"

# A proof in one step needs no base case beyond equal starting registers
if [ $induct_rc -eq 0 ] && [[ $simple == *" 0 open" ]]; then
  finish PASS "equivalent to $gold_id, $unmatched unmatched register names, one-step proof in ${induct_time} s"
fi

# -----------------------------------------------------------------------------
# Bounded run from reset
# -----------------------------------------------------------------------------
# The points left open by the one-step proof are compared from reset, with
# the proven points shared by both sides. The first point to differ is a real
# difference, so a failure here comes with a trace, and a pass is the base
# case of the induction.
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
python3 "$here/equiv_match.py" harness "$work/miter.json" "$work/equiv_bmc.sv" ||
  finish FAIL "cannot write the harness"

cat >"$work/equiv_bmc.sby" <<EOF
[options]
mode bmc
depth $depth

[engines]
abc bmc3

[script]
read_rtlil miter.il
read_verilog -formal -sv equiv_bmc.sv
hierarchy -top equiv_bmc
prep -top equiv_bmc

[files]
$work/miter.il
$work/equiv_bmc.sv
EOF
start=$SECONDS
(cd "$work" && nice -n 10 timeout "$limit" sby -f equiv_bmc.sby >bmc.log 2>&1)
bmc_rc=$?
bmc_time=$((SECONDS - start))
bmc_status=$(awk '{ print $1 }' "$work/equiv_bmc/status" 2>/dev/null)
trace=$(ls "$work"/equiv_bmc/engine_0/trace*.vcd 2>/dev/null | head -n 1)
if [ $bmc_rc -eq 124 ]; then
  bmc="timed out after $limit s"
elif [ "$bmc_status" = PASS ]; then
  bmc="no difference in $depth cycles, ${bmc_time} s"
elif [ "$bmc_status" = FAIL ] && [ -n "$trace" ]; then
  python3 "$here/equiv_match.py" trace "$trace" >"$work/differ.txt"
  bmc="difference found in ${bmc_time} s, trace $trace"
else
  bmc="did not finish (${bmc_status:-no status}), see $work/bmc.log"
fi
echo "bounded: $bmc"

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
if [ "$bmc_status" = FAIL ]; then
  cat "$work/differ.txt"
  finish FAIL "the gate differs from $gold_id"
elif [ $induct_rc -ne 0 ] || [ "$bmc_status" != PASS ]; then
  sed 's/^/open /' "$work/unproven.txt" | head -n 20
  finish FAIL "undecided, no difference found and no proof"
elif [ "$depth" -lt "$seq" ]; then
  finish FAIL "the bounded run of $depth cycles is shorter than the induction of $seq"
fi
finish PASS "equivalent to $gold_id, $unmatched unmatched register names, proof by induction in ${induct_time} s, base case in ${bmc_time} s"
