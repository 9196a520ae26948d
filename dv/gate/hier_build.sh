#!/usr/bin/env bash
# =============================================================================
# hier_build.sh : Hierarchical Verilator build with untimed blocks
# =============================================================================
# Usage: dv/gate/hier_build.sh DIR JOBS MAKEVARS TOP -- VERILATOR ARGS...
# Verilator 5.052 refuses --lib-create with --timing for a block that holds
# delays ("--lib-create with --timing and delays"). The ## cycle delays of the
# nwl_top assertions count as delays in the several-instance testbench, and
# the step unit netlist blocks of the gate-level testbench are refused alike.
# Neither block holds a timing control that Verilator simulates, so the
# generated arguments of every block other than TOP are changed to
# --no-timing, and the testbench sources, which no block uses, are taken out
# of them. Verilator's own run of the blocks fails on that error, which is the
# only one accepted from it.

set -u
dir=$1
jobs=$2
makevars=$3
top=$4
shift 5

mkdir -p "$dir"
"$@" --hierarchical -Mdir "$dir" > "$dir/verilate.log" 2>&1
rc=$?
hier_mk=$(ls "$dir"/V*_hier.mk 2> /dev/null)
blocks=$(ls "$dir"/V*__hierMkArgs.f 2> /dev/null | grep -v "/V${top}__hierMkArgs.f$")
if [ -z "$hier_mk" ] || [ -z "$blocks" ]; then
  tail -20 "$dir/verilate.log"
  echo "hier_build: no hierarchical make file or block arguments in $dir"
  exit 1
fi
if [ $rc -ne 0 ]; then
  others=$(grep '^%Error' "$dir/verilate.log" \
    | grep -v -e 'Unsupported: --lib-create with --timing and delays' \
              -e '^%Error: Exiting due to' -e 'hier_verilation exited with' \
              -e '^%Error: Command Failed')
  if ! grep -q 'Unsupported: --lib-create with --timing and delays' "$dir/verilate.log" \
     || [ -n "$others" ]; then
    tail -20 "$dir/verilate.log"
    echo "hier_build: Verilator failed"
    exit 1
  fi
fi

# Under a calling make the compile joins its job server
jobs_arg=(-j"$jobs")
[[ " ${MAKEFLAGS:-} " == *"jobserver"* ]] && jobs_arg=()

# shellcheck disable=SC2086
sed -i -e 's/"--timing"/"--no-timing"/' -e '/dv\/tb\/.*\.sv"\?$/d' $blocks
make -C "$dir" -f "$(basename "$hier_mk")" -j 1 hier_verilation > "$dir/block.log" 2>&1 \
  || { tail -20 "$dir/block.log"; echo "hier_build: verilation of the blocks failed"; exit 1; }
# shellcheck disable=SC2086
make -C "$dir" -f "$(basename "$hier_mk")" "${jobs_arg[@]}" $makevars hier_build > "$dir/compile.log" 2>&1 \
  || { tail -20 "$dir/compile.log"; echo "hier_build: compile failed"; exit 1; }
