#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : Run SymbiYosys proofs and summarize
# =============================================================================
# Usage: dv/formal/run_formal.sh OUTDIR PROOF...
# Every proof runs its prove task, then its cover task. A proof named
# BASE_VARIANT without a script of its own runs the tasks prove_VARIANT and
# cover_VARIANT of BASE.sby. A proof passes only when both end in PASS. A
# failed, undecided, crashed, missing or timed-out task fails it. FORMAL_JOBS
# proofs run at once, each task limited to FORMAL_TIMEOUT s.
# A proof listed as formal-PROOF in dv/tests/known_failures.txt still runs and
# is reported, but its failure does not fail the run.

set -u
OUTDIR=$1
shift
JOBS=${FORMAL_JOBS:-2}
LIMIT=${FORMAL_TIMEOUT:-900}
SBY=${SBY:-sby}
KNOWN=dv/tests/known_failures.txt
mkdir -p "$OUTDIR"

# One proof, verdict in OUTDIR/PROOF.result
run_proof() {
  local proof=$1
  local verdict=PASS
  local report=""
  local script=dv/formal/$proof.sby
  local variant=""
  local kind task start rc seconds result log
  if [ ! -f "$script" ] && [ "${proof%_*}" != "$proof" ]; then
    script=dv/formal/${proof%_*}.sby
    variant=_${proof##*_}
  fi
  for kind in prove cover; do
    task=$kind$variant
    log=$OUTDIR/${proof}_$kind.log
    start=$(date +%s)
    if ! command -v "$SBY" > /dev/null; then
      echo "$SBY not found" > "$log"
      rc=127
    elif [ ! -f "$script" ]; then
      echo "$script not found" > "$log"
      rc=127
    elif ! sed -n '/^\[tasks\]/,/^\[/p' "$script" | grep -q "^$task\( \|$\)"; then
      echo "task $task not found in $script" > "$log"
      rc=127
    else
      timeout "$LIMIT" "$SBY" -f "$script" -d "$OUTDIR/${proof}_$kind" "$task" \
        > "$log" 2>&1
      rc=$?
    fi
    seconds=$(($(date +%s) - start))
    if [ "$rc" -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$log"; then
      result=PASS
    elif [ "$rc" -eq 124 ]; then
      result=TIMEOUT
    else
      result=$(grep -o 'DONE ([A-Z]*' "$log" | tail -1 | cut -c7-)
      result=${result:-ERROR}
    fi
    [ "$result" = PASS ] || verdict=FAIL
    report="$report $task $result ${seconds}s,"
  done
  {
    echo "formal-$proof:${report%,}"
    if [ "$verdict" = FAIL ]; then
      grep -h -E 'failed assertion|unreached cover|ERROR|not found' \
        "$OUTDIR/${proof}_prove.log" "$OUTDIR/${proof}_cover.log" | sed 's/^/  /' | head -10
    fi
    echo "$verdict formal-$proof"
  } > "$OUTDIR/$proof.result"
}

# Proofs in parallel
pids=()
for proof in "$@"; do
  rm -f "$OUTDIR/$proof.result"
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
  run_proof "$proof" &
  pids+=($!)
done
wait "${pids[@]}"

# Summary
passed=0
failed=0
known=0
for proof in "$@"; do
  if [ -f "$OUTDIR/$proof.result" ]; then
    cat "$OUTDIR/$proof.result"
  else
    echo "FAIL formal-$proof"
  fi
  if grep -qx "PASS formal-$proof" "$OUTDIR/$proof.result" 2> /dev/null; then
    passed=$((passed + 1))
    if [ -f "$KNOWN" ] && grep -q "^formal-$proof " "$KNOWN"; then
      echo "NOTE formal-$proof passes but is listed in $KNOWN"
    fi
  elif [ -f "$KNOWN" ] && grep -q "^formal-$proof " "$KNOWN"; then
    known=$((known + 1))
    echo "KNOWN-FAIL formal-$proof: $(grep "^formal-$proof " "$KNOWN" | cut -d' ' -f2-)"
  else
    failed=$((failed + 1))
  fi
done
echo "known failures: $known"
echo "$passed passed, $((failed + known)) failed"
[ "$failed" -eq 0 ]
