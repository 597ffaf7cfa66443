#!/usr/bin/env bash
# =============================================================================
# run_top_mutant.sh : short top-level case set for the top mutant rows
# =============================================================================
set -u
cd "$(dirname "$0")/../.."

exec dv/tests/run_top.sh basic_1k_sideband bank_switch reset_mid_traffic \
  dac_ready_drops capture_clip_limit capture_dac_stall
