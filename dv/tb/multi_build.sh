#!/usr/bin/env bash
# =============================================================================
# multi_build.sh : Hierarchical build of the several-instance testbench
# =============================================================================
# Usage: dv/tb/multi_build.sh DIR JOBS MAKEVARS -- VERILATOR ARGS...
# Verilator 5.052 refuses --lib-create with --timing for a block that holds
# delays, and the ## cycle delays of the nwl_top assertions count as delays.
# The testbench needs --timing, so the generated arguments of the nwl_top
# block are changed to --no-timing, and the testbench sources, which that
# block does not use, are taken out of them. Verilator's own run of the
# block fails on that error, which is the only one accepted from it.

set -u
dir=$1
jobs=$2
makevars=$3
shift 4

mkdir -p "$dir"
"$@" --hierarchical -Mdir "$dir" > "$dir/verilate.log" 2>&1
rc=$?
block_args=$dir/Vnwl_top__hierMkArgs.f
hier_mk=$(ls "$dir"/V*_hier.mk 2> /dev/null)
if [ ! -f "$block_args" ] || [ -z "$hier_mk" ]; then
  tail -20 "$dir/verilate.log"
  echo "multi_build: no hierarchical make file or block arguments in $dir"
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
    echo "multi_build: Verilator failed"
    exit 1
  fi
fi

# Under a calling make the compile joins its job server
jobs_arg=(-j"$jobs")
[[ " ${MAKEFLAGS:-} " == *"jobserver"* ]] && jobs_arg=()

sed -i -e 's/"--timing"/"--no-timing"/' -e '/dv\/tb\/.*\.sv$/d' "$block_args"
make -C "$dir" -f "$(basename "$hier_mk")" -j 1 hier_verilation > "$dir/block.log" 2>&1 \
  || { tail -20 "$dir/block.log"; echo "multi_build: verilation of the blocks failed"; exit 1; }
# shellcheck disable=SC2086
make -C "$dir" -f "$(basename "$hier_mk")" "${jobs_arg[@]}" $makevars hier_build > "$dir/compile.log" 2>&1 \
  || { tail -20 "$dir/compile.log"; echo "multi_build: compile failed"; exit 1; }
