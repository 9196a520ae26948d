#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint of the shipped build
# =============================================================================
set -eu
FILELIST=${1:-rtl/nwl_top.f}
MODELS=rtl/macro/macro.f
TOP=nwl_top
LOG=$(mktemp)
trap 'rm -f "$LOG"' EXIT

echo "lint: verilator -Wall $FILELIST $MODELS"
verilator --lint-only -Wall --top-module "$TOP" syn/lint_waivers.vlt -f "$FILELIST" -f "$MODELS"

# Waivers are one option per line in syn/slang_waivers.txt, each after its reason
echo "lint: slang $FILELIST $MODELS"
WAIVERS=$(grep -v '^#' syn/slang_waivers.txt | grep -v '^$' || true)
# shellcheck disable=SC2086
slang --top "$TOP" -f "$FILELIST" -f "$MODELS" $WAIVERS > "$LOG" 2>&1 || true
cat "$LOG"
grep -q "Build succeeded: 0 errors, 0 warnings" "$LOG" || { echo "lint: slang findings"; exit 1; }
echo "lint: clean"
