#!/usr/bin/env bash
# =============================================================================
# run_gate.sh : unit test and reset check on a netlist
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

design=${1:-${DESIGN:-tdv_guard}}
# GATE_STAGE=synth takes the netlist of make synth in place of the routed one.
case ${GATE_STAGE:-route} in
  route) stage_netlist=pnr/$design/results/ihp-sg13g2/$design/base/6_final.v ;;
  synth) stage_netlist=syn/$design/results/ihp-sg13g2/$design/base/1_2_yosys.v ;;
  *)
    echo "FAIL: GATE_STAGE must be route or synth"
    exit 1
    ;;
esac
netlist=${GATE_NETLIST:-${BUILD:-build}/$stage_netlist}
work=${BUILD:-build}/gate/$design
cells_dir=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
cells=("$cells_dir/sg13g2_udp.v" "$cells_dir/sg13g2_stdcell.v")
liberty=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib

sram_models=(syn/gate/tdv_gate_sram_1p.sv
  syn/gate/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
  syn/gate/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv)

# The unit test runs with the netlist in place of the module's RTL, behind a
# shell with the RTL ports, and the rest of its unit from the RTL.
unit_vectors=()
unit_flags=()
unit_args=()
case $design in
  tdv_guard)
    unit_top=tb_guard
    unit_bench=(dv/unit/guard/tb_guard.sv)
    reset_top=tdv_guard_reset_tb
    reset_bench=(syn/gate/tdv_guard_reset_tb.sv)
    shell=(rtl/common/tdv_pkg.sv syn/gate/tdv_guard_shell.sv)
    ;;
  tdv_tr_kernel_store)
    unit_top=tb_tr
    mapfile -t unit_rtl < <(grep -v "/$design.sv\$" rtl/tr/tr.f)
    unit_bench=(rtl/common/tdv_ram_1p.sv rtl/common/tdv_isqrt.sv rtl/common/tdv_div.sv
      "${unit_rtl[@]}" dv/unit/tr/tb_tr.sv)
    unit_vectors=(dv/unit/tr/tr_vectors.py "$work/vectors" 1)
    unit_flags=(--timescale 1ns/1ps)
    unit_args=(+VECTORS="$work/vectors")
    reset_top=tdv_tr_kernel_store_reset_tb
    reset_bench=(syn/gate/tdv_tr_kernel_store_reset_tb.sv)
    shell=(rtl/common/tdv_pkg.sv syn/gate/tdv_tr_kernel_store_shell.sv)
    ;;
  *)
    echo "FAIL: no gate-level bench for $design"
    exit 1
    ;;
esac

if [ ! -f "$netlist" ]; then
  echo "FAIL: no netlist $netlist, run make pnr or make synth DESIGN=$design first"
  exit 1
fi
mkdir -p "$work"

# -----------------------------------------------------------------------------
# Netlist under its own name, behind the shell with the RTL ports
# -----------------------------------------------------------------------------
sed -E "s/^module $design *\(/module ${design}_netlist(/" "$netlist" >"$work/netlist.v"
grep -q "^module ${design}_netlist(" "$work/netlist.v" || {
  echo "FAIL: module $design not found in $netlist"
  exit 1
}

check() {
  local name=$1 log=$2
  if ! grep -q '^PASS' "$log" || grep -q '^FAIL' "$log"; then
    tail -n 5 "$log"
    echo "FAIL: $design $name, see $log"
    exit 1
  fi
  echo "PASS: $design $name"
}

# -----------------------------------------------------------------------------
# Unit test in Verilator from random register values
# -----------------------------------------------------------------------------
# Verilator runs the cells as their Liberty functions, because the flops of
# the Verilog cell models do not count under it. The bench leaves out what it
# cannot do on a netlist when TDV_GATE_LEVEL is defined.
yosys -q -p "read_liberty -ignore_miss_func $liberty; read_verilog -sv -lib ${sram_models[*]};
  read_verilog $work/netlist.v;
  hierarchy -top ${design}_netlist; flatten; opt_clean -purge;
  write_verilog -noattr $work/netlist_function.v" >"$work/function.log" 2>&1 || {
  tail -n 20 "$work/function.log"
  echo "FAIL: $design netlist to cell functions, see $work/function.log"
  exit 1
}
if [ ${#unit_vectors[@]} -gt 0 ] && ! python3 "${unit_vectors[@]}" >"$work/vectors.log" 2>&1; then
  tail -n 20 "$work/vectors.log"
  echo "FAIL: $design unit test vectors, see $work/vectors.log"
  exit 1
fi
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -DTDV_GATE_LEVEL -j "${JOBS:-2}" --x-assign unique --x-initial unique "${unit_flags[@]}" \
  -Mdir "$work/obj" --top-module "$unit_top" -o "$unit_top" \
  "$work/netlist_function.v" "${sram_models[@]}" "${shell[@]}" "${unit_bench[@]}" \
  >"$work/unit_build.log" 2>&1; then
  tail -n 20 "$work/unit_build.log"
  echo "FAIL: $design unit test build, see $work/unit_build.log"
  exit 1
fi
timeout 1800 "$work/obj/$unit_top" +verilator+rand+reset+2 +verilator+seed+7 "${unit_args[@]}" >"$work/unit.log" 2>&1 || true
check "unit test on the netlist" "$work/unit.log"

# -----------------------------------------------------------------------------
# Reset from unknown state in Icarus
# -----------------------------------------------------------------------------
# Timing checks are off because the netlist carries no delays, so every
# register starts at X and only reset brings it to a value.
if ! iverilog -g2012 -gno-specify -Wno-timescale -o "$work/reset.vvp" -s "$reset_top" \
  "${cells[@]}" "$work/netlist.v" "${sram_models[@]}" "${shell[@]}" "${reset_bench[@]}" \
  >"$work/reset_build.log" 2>&1; then
  grep -v 'sorry: ifnone' "$work/reset_build.log" | tail -n 20
  echo "FAIL: $design reset check build, see $work/reset_build.log"
  exit 1
fi
timeout 1800 vvp -n "$work/reset.vvp" >"$work/reset.log" 2>&1 || true
check "reset from unknown state" "$work/reset.log"
