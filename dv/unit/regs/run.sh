#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the register unit testbench
# =============================================================================
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/build_list.sh
export TMPDIR=/tmp

build=${BUILD:-build}/unit_regs
mkdir -p "$build"

# The header, the specification and the testbench's map must agree
if ! python3 dv/unit/regs/check_map.py; then
  exit 1
fi

# Warnings do not stop the build here, because make lint owns them
if ! verilator --binary --timing --assert -Wno-fatal --timescale 1ns/1ps -j "${JOBS:-2}" \
  --x-assign unique --x-initial unique \
  --top-module tdv_regs_tb --Mdir "$build/obj" -o tdv_regs_tb \
  rtl/common/tdv_pkg.sv rtl/common/tdv_adapt_pkg.sv -f rtl/regs/regs.f \
  dv/tb/tdv_tb_pkg.sv dv/tb/tdv_tb_apb_master.sv dv/unit/regs/tdv_regs_tb.sv \
  >"$build/build.log" 2>&1; then
  echo "FAIL build: see $build/build.log"
  tail -n 20 "$build/build.log"
  exit 1
fi

# Flops start from random values, so only reset brings the unit to order
"$build/obj/tdv_regs_tb" +verilator+rand+reset+2 +verilator+seed+7 | tee "$build/sim.log"
rc=${PIPESTATUS[0]}
RC=$rc LOG=$build/sim.log unit_pass unit_regs
