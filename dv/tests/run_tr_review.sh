#!/usr/bin/env bash
# =============================================================================
# run_tr_review.sh : TR review cases with pass counts and budgets
# =============================================================================
set -u
cd "$(dirname "$0")/../.."

cases_dir=dv/tests/cases
cases=(tr_review_realtime_8k tr_review_kernel_reload_8k tr_review_two_32k
  tr_review_passes_half_period)

# Runs left by an earlier run_top.sh can be checked without simulating again
if [ -n "${TR_REVIEW_RUNS:-}" ]; then
  runs=$TR_REVIEW_RUNS
  status=0
else
  export TOP_BUILD=${TOP_BUILD:-build/tr_review}
  runs=$TOP_BUILD/runs
  dv/tests/run_top.sh "${cases[@]}"
  status=$?
fi

# -----------------------------------------------------------------------------
# Pass counts and budgets
# -----------------------------------------------------------------------------
for name in "${cases[@]}"; do
  case_file=$cases_dir/$name.json
  if ! grep -q '"tr_review"' "$case_file"; then
    continue
  fi
  if ! python3 dv/model/check_tr_review.py "$case_file" "$runs/$name"; then
    status=1
  fi
done
exit $status
