#!/usr/bin/env bash
# =============================================================================
# run.sh : equivalence proofs of the waived mutant rows
# =============================================================================
set -u
cd "$(dirname "$0")/../../.."
export TMPDIR=/tmp

here=dv/mutants/equiv
build=build/mutants/equiv
status=0

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
# Write the unchanged RTL file as gold.sv and the mutant as gate.sv, with
# the row found by its old text nearest the drawn line
make_pair() {
  python3 dv/mutants/table.py pair "$1" "$2"
}

report() {
  local name=$1 rc=$2 log=$3
  if [ "$rc" -eq 0 ]; then
    echo "PASS $name"
  else
    echo "FAIL $name: exit $rc, see $log"
    status=1
  fi
}

# -----------------------------------------------------------------------------
# M21: tdv_div at the limiter widths, by eqy
# -----------------------------------------------------------------------------
work=$build/M21
rm -rf "$work"
mkdir -p "$work"
if make_pair M21 "$work"; then
  cp "$here/m21.eqy" "$work/"
  (cd "$work" && timeout 900 eqy -f m21.eqy) >"$work/eqy.log" 2>&1
  report M21 $? "$work/eqy.log"
else
  report M21 1 "the table row"
fi

# -----------------------------------------------------------------------------
# M29: tdv_guard from reset, by equiv_induct
# -----------------------------------------------------------------------------
# prefix_r differs only while sym_on_r is clear, where nothing reads it, so
# it is left unmatched and sym_on_r && prefix_r is kept as the matched point.
work=$build/M29
rm -rf "$work"
mkdir -p "$work"
if make_pair M29 "$work"; then
  cp rtl/common/tdv_pkg.sv rtl/guard/tdv_guard_fetch.sv "$here/m29.ys" "$here/m29_blacklist.txt" "$work/"
  for side in gold gate; do
    sed -i -e "s/^module tdv_guard\$/module tdv_guard_$side/" \
      -e '/^  assign sym_continue = /a\  (* keep *) logic prefix_live;\n  assign prefix_live = sym_on_r \&\& prefix_r;' \
      "$work/$side.sv"
  done
  (cd "$work" && timeout 900 yosys -q -l equiv.log m29.ys) >/dev/null 2>&1
  report M29 $? "$work/equiv.log"
else
  report M29 1 "the table row"
fi

exit $status
