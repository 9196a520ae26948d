#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint, Verible format check
# =============================================================================
set -eu
FILELIST=${1:-rtl/nwl_top.f}
MODELS=rtl/macro/macro.f
TOP=nwl_top
LOG=$(mktemp)
EXPECTED=$(mktemp)
FORMATTED=$(mktemp)
trap 'rm -f "$LOG" "$EXPECTED" "$FORMATTED"' EXIT

echo "lint: verilator -Wall $FILELIST $MODELS"
verilator --lint-only -Wall --top-module "$TOP" syn/lint_waivers.vlt -f "$FILELIST" -f "$MODELS"

# Waivers are one option per line in syn/slang_waivers.txt, each after its reason
echo "lint: slang $FILELIST $MODELS"
WAIVERS=$(grep -v '^#' syn/slang_waivers.txt | grep -v '^$' || true)
# shellcheck disable=SC2086
slang --top "$TOP" -f "$FILELIST" -f "$MODELS" $WAIVERS > "$LOG" 2>&1 || true
cat "$LOG"
grep -q "Build succeeded: 0 errors, 0 warnings" "$LOG" || { echo "lint: slang findings"; exit 1; }

# Every RTL file must come out of the formatter unchanged. The output is
# compared rather than using --verify, which exits 0 on a file that does not
# parse. nwl_pkg keeps its localparam blocks aligned on "=", which the
# formatter cannot do, so there the spaces before "=" of one-line localparams
# are closed up before the comparison.
echo "lint: verible-verilog-format rtl/*.sv"
command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format not found"; exit 1; }
UNFORMATTED=0
for FILE in rtl/*.sv; do
  if ! verible-verilog-format --failsafe_success=false "$FILE" > "$FORMATTED"; then
    echo "lint: $FILE does not parse"
    UNFORMATTED=1
    continue
  fi
  if [ "$FILE" = rtl/nwl_pkg.sv ]; then
    sed -E 's/^( *localparam [^=]*[^ =]) +=(.*;)$/\1 =\2/' "$FILE" > "$EXPECTED"
  else
    cp "$FILE" "$EXPECTED"
  fi
  if ! diff "$EXPECTED" "$FORMATTED" > /dev/null; then
    echo "lint: $FILE needs formatting"
    diff "$EXPECTED" "$FORMATTED" | head -20
    UNFORMATTED=1
  fi
done
[ "$UNFORMATTED" -eq 0 ] || { echo "lint: unformatted files"; exit 1; }
echo "lint: clean"
