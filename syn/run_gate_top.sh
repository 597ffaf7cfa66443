#!/usr/bin/env bash
# =============================================================================
# run_gate_top.sh : top-level cases with one unit as a netlist
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
source syn/gate_common.sh

build=${BUILD:-build}
units=${GATE_UNITS:-tdv_intake tdv_tr_engine tdv_tr_step tdv_guard tdv_interp tdv_dpd
  tdv_skid_fifo tdv_regs tdv_obs_align tdv_regress tdv_solver tdv_adapt}
jobs=${JOBS:-4}

# -----------------------------------------------------------------------------
# Case of each unit
# -----------------------------------------------------------------------------
# Suite and case. The closed-loop case is the shortest one that takes a bank
# through capture, regression, solve, switch and rollback.
unit_case() {
  case $1 in
    tdv_intake | tdv_tr_engine | tdv_tr_step) echo "top tr_wrap_peak" ;;
    tdv_guard | tdv_interp | tdv_dpd) echo "top mode_bypass_frozen" ;;
    tdv_skid_fifo) echo "top dac_ready_drops" ;;
    tdv_regs) echo "top reg_kernel_readback" ;;
    tdv_obs_align | tdv_regress | tdv_solver | tdv_adapt) echo "loop loop_rollback_1k" ;;
    *) return 1 ;;
  esac
}

# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------
# Writes one result line to <work>/result, and the details to <work>/log.
run_unit() {
  local unit=$1 work=$build/gate_top/$1
  local suite name netlist source commit shell rtl_file start
  rm -rf "$work"
  mkdir -p "$work"
  start=$SECONDS
  read -r suite name < <(unit_case "$unit") || {
    echo "FAIL $unit: no top-level case for this unit" >"$work/result"
    return
  }

  # GATE_CASE runs another case in place of the unit's own
  if [ -n "${GATE_CASE:-}" ]; then
    name=$GATE_CASE
    suite=top
    [ -f "dv/tests/cases/loop/$name.json" ] && suite=loop
  fi
  result() {
    echo "$1 $unit: netlist $source $commit, $suite case $name, $2, $((SECONDS - start)) s" >"$work/result"
  }

  # The routed netlist where the build folder holds one, else the synthesized
  netlist=$build/pnr/$unit/results/ihp-sg13g2/$unit/base/6_final.v
  source=routed
  commit=$(cat "$build/pnr/$unit/commit.txt" 2>/dev/null || echo "of unknown commit")
  if [ ! -s "$netlist" ]; then
    netlist=$build/syn/$unit/results/ihp-sg13g2/$unit/base/1_2_yosys.v
    source=synthesized
    commit=$(cat "$build/syn/$unit/commit.txt" 2>/dev/null || echo "of unknown commit")
    if [ ! -s "$netlist" ]; then
      result FAIL "no netlist, run make synth DESIGN=$unit"
      return
    fi

    # The stamp of make synth covers the sources, the configuration and the
    # flow variables, and either setting of the kept hierarchy is accepted.
    local stamp0 stamp1
    stamp0=$({ syn/unit_files.sh "$unit" --stamp; echo "SYNTH_HIERARCHICAL=0"; } | sha1sum | cut -c1-40)
    stamp1=$({ syn/unit_files.sh "$unit" --stamp; echo "SYNTH_HIERARCHICAL=1"; } | sha1sum | cut -c1-40)
    case $(cat "$build/syn/$unit/sources.sha1" 2>/dev/null) in
      "$stamp0" | "$stamp1") ;;
      *)
        result FAIL "netlist older than the sources, run make synth DESIGN=$unit"
        return
        ;;
    esac
  fi

  # Netlist on cell functions, its ports against the RTL's
  local parameters=()
  if [ -f "syn/designs/$unit.mk" ]; then
    read -r -a parameters < <(sed -n 's/^export VERILOG_TOP_PARAMS *= *//p' "syn/designs/$unit.mk")
  fi
  local pairs=() index
  for ((index = 0; index + 1 < ${#parameters[@]}; index += 2)); do
    pairs+=("${parameters[index]}=${parameters[index + 1]}")
  done
  if ! { gate_rename "$unit" "$netlist" "$work" && gate_function "$unit" "$work" &&
    gate_port_check "$unit" "$work" "${pairs[@]}"; } >"$work/log" 2>&1; then
    result FAIL "$(tail -n 1 "$work/log")"
    return
  fi

  # A unit with array ports runs behind its shell, and any other takes the
  # netlist under its own module name.
  shell=syn/gate/${unit}_shell.sv
  if [ ! -f "$shell" ]; then
    shell=""
    sed -i -E "s/^module ${unit}_netlist\(/module ${unit}(/" "$work/netlist_function.v"
  fi

  # File list of the top with the unit's own file replaced
  syn/unit_files.sh tdv_top >"$work/rtl.f"
  rtl_file=$(grep -c "/$unit\.sv\$" "$work/rtl.f")
  if [ "$rtl_file" != 1 ]; then
    result FAIL "$rtl_file files named $unit.sv in the top file list"
    return
  fi
  {
    grep -v "/$unit\.sv\$" "$work/rtl.f"
    printf '%s\n' "${sram_models[@]}" "$work/netlist_function.v" $shell
  } >"$work/files.f"

  # The top-level runner builds and runs the case. The model is compiled at
  # -O1 and its initial code at -O0, as in the unit runs on netlists.
  local status=0
  SUITE=$suite TOP_BUILD=$work TOP_FILELIST=$work/files.f KNOWN_FAILING=/dev/null JOBS=$jobs \
    SIM_TIMEOUT=${GATE_TIMEOUT:-7200} \
    TOP_VFLAGS="-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0" \
    dv/tests/run_top.sh "$name" >>"$work/log" 2>&1 || status=1

  # The runner builds with -Wno-fatal, so a port or width warning at the
  # swapped instance or in its shell fails the run here.
  local warnings
  warnings=$(grep -E '^%Warning-(WIDTH[A-Z]*|PIN[A-Z]*|ENUMVALUE|IMPLICIT)' "$work/build.log" |
    grep -E "rtl/top/tdv_top\.sv|syn/gate/${unit}_shell\.sv" | head -n 3)
  if [ -n "$warnings" ]; then
    echo "$warnings" >>"$work/log"
    result FAIL "port or width warning at the instance, see $work/build.log"
  elif [ $status -eq 0 ] && grep -q "^PASS $name\$" "$work/log"; then
    result PASS "DAC stream and reads match the model"
  else
    result FAIL "$(grep -E "^(FAIL|XFAIL|XPASS) " "$work/log" | tail -n 1)"
  fi
}

# -----------------------------------------------------------------------------
# Units, two at a time
# -----------------------------------------------------------------------------
for unit in $units; do
  while [ "$(jobs -rp | wc -l)" -ge "${GATE_UNIT_JOBS:-2}" ]; do
    wait -n || true
  done
  run_unit "$unit" &
done
wait

passed=0
failed=0
for unit in $units; do
  line=$(cat "$build/gate_top/$unit/result" 2>/dev/null || echo "FAIL $unit: no result")
  echo "$line"
  case $line in
    PASS*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
