#!/usr/bin/env bash
# =============================================================================
# run_synth.sh : OpenROAD flow synthesis and slow-corner timing of one module
# =============================================================================
set -eu
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

design=${1:-tdv_top}
work=$PWD/build/syn/$design
mkdir -p "$work"

# Expand the nested file list into absolute paths
files=$(python3 - <<'PY'
import os
def expand(path):
    out = []
    for line in open(path):
        line = line.strip()
        if not line:
            continue
        if line.startswith('-f '):
            out += expand(line[3:].strip())
        else:
            out.append(os.path.abspath(line))
    return out
print(' '.join(expand('rtl/tdv_top.f')))
PY
)

make -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$PWD/syn/config.mk" \
  DESIGN_NAME="$design" \
  PROJECT_ROOT="$PWD" \
  VERILOG_FILES="$files" \
  WORK_HOME="$work" \
  NUM_CORES="$(nproc)" \
  synth

netlist=$(find "$work/results" -name 1_synth.v -o -name 1_2_yosys.v | head -n 1)
if [ -z "$netlist" ]; then
  echo "FAIL synth $design: no netlist"
  exit 1
fi

# Pre-layout timing at the slow corner
lib_dir=$PDK_ROOT/ihp-sg13g2/libs.ref
sta_tcl=$work/sta.tcl
cat >"$sta_tcl" <<TCL
read_liberty $lib_dir/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty $lib_dir/sg13g2_sram/lib/RM_IHPSG13_1P_1024x64_c2_bm_bist_slow_1p08V_125C.lib
read_liberty $lib_dir/sg13g2_sram/lib/RM_IHPSG13_1P_2048x64_c2_bm_bist_slow_1p08V_125C.lib
read_verilog $netlist
link_design $design
read_sdc $PWD/syn/constraint.sdc
report_checks -path_delay max -group_path_count 5 -format end
report_wns
report_tns
exit
TCL
sta -no_init -exit "$sta_tcl" | tee "$work/timing_slow.txt"
grep -E "^Chip area|Number of cells" -r "$work/reports" 2>/dev/null | head -n 5 || true
