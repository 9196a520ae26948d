#!/usr/bin/env bash
# =============================================================================
# coverage.sh : Merge coverage data, apply thresholds, check cover points
# =============================================================================
# Usage: scripts/coverage.sh OUT LCOVRC LINE_MIN BRANCH_MIN DAT...
# Every DAT must exist. Figures are those of lcov over the files in rtl/
# after the exclusions of LCOVRC.

set -u
OUT=$1
LCOVRC=$2
LINE_MIN=$3
BRANCH_MIN=$4
shift 4
status=0
fail() { echo "coverage: $*"; status=1; }

for tool in verilator_coverage lcov genhtml python3; do
  command -v "$tool" > /dev/null || { echo "coverage: $tool not found"; exit 1; }
done

# Data of every run
present=()
for dat in "$@"; do
  if [ -s "$dat" ]; then present+=("$dat"); else fail "no data from $(basename "$dat" .dat)"; fi
done
[ "${#present[@]}" -gt 0 ] || { echo "coverage: no coverage data at all"; exit 1; }
echo "coverage: data from ${#present[@]} of $# runs"

# Merge and convert
rm -f "$OUT/merged.dat" "$OUT/all.info" "$OUT/rtl.info"
verilator_coverage --write "$OUT/merged.dat" "${present[@]}" || exit 1
verilator_coverage --write-info "$OUT/all.info" "$OUT/merged.dat" || exit 1

# RTL files only, assertion regions filtered out
lcov --config-file "$LCOVRC" --filter region --add-tracefile "$OUT/all.info" \
  --include 'rtl/*' --output-file "$OUT/rtl.info" > "$OUT/lcov.log" 2>&1 \
  || { cat "$OUT/lcov.log"; echo "coverage: lcov failed"; exit 1; }
lcov --config-file "$LCOVRC" --summary "$OUT/rtl.info" 2>&1 | tee "$OUT/summary.txt"
genhtml --config-file "$LCOVRC" --quiet --output-directory "$OUT/html" "$OUT/rtl.info" \
  > "$OUT/genhtml.log" 2>&1 || fail "genhtml failed, see $OUT/genhtml.log"

# Thresholds on the totals, from the LF/LH and BRF/BRH records
read -r line_hit line_all branch_hit branch_all < <(awk -F: '
  $1 == "LH" { lh += $2 } $1 == "LF" { lf += $2 }
  $1 == "BRH" { bh += $2 } $1 == "BRF" { bf += $2 }
  END { print lh + 0, lf + 0, bh + 0, bf + 0 }' "$OUT/rtl.info")
echo "coverage: lines $line_hit of $line_all, branches $branch_hit of $branch_all"
[ "$line_all" -gt 0 ] && [ $((line_hit * 100)) -ge $((LINE_MIN * line_all)) ] \
  || fail "line coverage below $LINE_MIN%"
[ "$branch_all" -gt 0 ] && [ $((branch_hit * 100)) -ge $((BRANCH_MIN * branch_all)) ] \
  || fail "branch coverage below $BRANCH_MIN%"

# Cover points of the verification plan
python3 scripts/cover_points.py "$OUT/merged.dat" doc/verification.rst || status=1

exit $status
