#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint of each shipped build
# =============================================================================
set -u
cd "$(dirname "$0")/.."

sram_dir=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
sram_models=("$sram_dir/RM_IHPSG13_1P_1024x64_c2_bm_bist.v"
             "$sram_dir/RM_IHPSG13_1P_2048x64_c2_bm_bist.v"
             "$sram_dir/RM_IHPSG13_1P_core_behavioral_bm_bist.v"
             "$sram_dir/RM_IHPSG13_2P_1024x32_c2_bm_bist.v"
             "$sram_dir/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v")
log=${BUILD:-build}/logs
mkdir -p "$log"
status=0

# Run one lint command and report it
check() {
  local name=$1
  shift
  if "$@" >"$log/lint_$name.log" 2>&1; then
    echo "PASS $name"
  else
    echo "FAIL $name: see $log/lint_$name.log"
    tail -n 20 "$log/lint_$name.log"
    status=1
  fi
}

# ---------------------------------------------------------------------------
# Simulation build (behavioural RAM models)
# ---------------------------------------------------------------------------
check verilator_sim verilator --lint-only -Wall --top-module tdv_top \
  scripts/lint_waivers.vlt -f rtl/tdv_top.f
check slang_sim slang --top tdv_top -Wextra -Wconversion -Werror -f rtl/tdv_top.f

# ---------------------------------------------------------------------------
# Synthesis build (PDK SRAM macros)
# ---------------------------------------------------------------------------
for model in "${sram_models[@]}"; do
  if [ ! -f "$model" ]; then
    echo "FAIL macro_build: SRAM model $model not found (PDK_ROOT unset or kit missing)"
    exit 1
  fi
done
# The PDK models carry specify blocks, which Verilator ignores with a warning.
check verilator_macro verilator --lint-only -Wall -Wno-SPECIFYIGN --top-module tdv_top -DTDV_SRAM_MACRO \
  scripts/lint_waivers.vlt -f rtl/tdv_top.f "${sram_models[@]}"
check slang_macro slang --top tdv_top -DTDV_SRAM_MACRO -Wextra -Wconversion -Werror \
  --suppress-warnings "$sram_dir" -f rtl/tdv_top.f "${sram_models[@]}"

# ---------------------------------------------------------------------------
# Signed selects that synthesis reads differently
# ---------------------------------------------------------------------------
# Every module is elaborated as a top as well, so that each unit is seen with
# the default parameters that its own synthesis uses.
modules=($(sed -nE 's/^module +(tdv_[a-z0-9_]+).*/\1/p' $(syn/unit_files.sh tdv_top)))
rm -f "$log/signed_select_ast.json"
if [ ${#modules[@]} -lt 2 ]; then
  echo "FAIL signed_select: no modules found in rtl/tdv_top.f"
  status=1
else
  tops=()
  for module in "${modules[@]}"; do
    tops+=(--top "$module")
  done
  check signed_select_ast slang "${tops[@]}" -DTDV_SRAM_MACRO --suppress-warnings "$sram_dir" \
    -f rtl/tdv_top.f "${sram_models[@]}" --ast-json "$log/signed_select_ast.json" --ast-json-source-info
  if [ -s "$log/signed_select_ast.json" ]; then
    check signed_select python3 scripts/signed_select.py "$log/signed_select_ast.json"
  else
    echo "FAIL signed_select: no AST from slang"
    status=1
  fi
fi

exit $status
