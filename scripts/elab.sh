#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration checks of the whole design
# =============================================================================
# Fails on any latch, combinational loop, undriven or multiply driven net.
# The top level is read with nwl_stage as a black box, and nwl_stage is read
# on its own. The twelve stages are instances of this one module with a
# different step strap, and checking all of them in one netlist takes over
# ten minutes.
set -eu
FILELIST=${1:-rtl/nwl_top.f}
OUT=${2:-build/elab}
MODELS=rtl/macro/macro.f
mkdir -p "$OUT"
export TMPDIR=/tmp

check() {
  local name=$1
  shift
  yosys -q -l "$OUT/$name.log" -p "
    read_slang $* -f $FILELIST -f $MODELS -D SYNTHESIS
    proc
    opt_clean
    check -assert
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  " > /dev/null 2>&1 || { tail -30 "$OUT/$name.log"; echo "elab: $name FAILED"; return 1; }
  echo "elab: $name clean"
}

check top --top nwl_top --blackboxed-module nwl_stage &
check stage --top nwl_stage &
status=0
for job in $(jobs -p); do
  wait "$job" || status=1
done
[ "$status" -eq 0 ] && echo "elab: clean" || { echo "elab: FAILED"; exit 1; }
