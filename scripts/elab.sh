#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration checks on the synthesis build
# =============================================================================
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

sram_dir=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_sram/lib
log=${BUILD:-build}/logs/elab.log
mkdir -p "$(dirname "$log")"
macros="RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_2048x64_c2_bm_bist
  RM_IHPSG13_2P_1024x32_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist"
liberty=""
for macro in $macros; do
  if [ ! -f "$sram_dir/${macro}_slow_1p08V_125C.lib" ]; then
    echo "FAIL elab: SRAM model for $macro not found (PDK_ROOT unset or kit missing)"
    exit 1
  fi
  liberty="$liberty
  read_liberty -lib $sram_dir/${macro}_slow_1p08V_125C.lib"
done

# The macros are read as black boxes from their Liberty views. Latches, loops,
# undriven and multiply driven nets all fail the run.
yosys -q -l "$log" -p "$liberty
  read_slang -DTDV_SRAM_MACRO -DSYNTHESIS --top tdv_top -f rtl/tdv_top.f
  hierarchy -check -top tdv_top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert -noinit
" >/dev/null 2>&1
rc=$?
if [ $rc -eq 0 ]; then
  echo "PASS elab"
else
  echo "FAIL elab: yosys exit $rc, see $log"
  grep -iE "error|warning|found" "$log" | head -n 20
fi
exit $rc
