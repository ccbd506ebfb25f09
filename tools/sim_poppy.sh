#!/usr/bin/env bash
# Run one test on Poppy
# usage: sim_poppy.sh WORKDIR FILELIST TOP SEED "DUT MODULES" [+plusargs...]
# An empty module list runs the whole testbench in four states, with every register at X.
# Exit 0 on a clean run, 3 when the sources did not build, otherwise the simulator's code.
set -u
workdir=$1
filelist=$2
top=$3
seed=$4
duts=$5
shift 5

mkdir -p "$workdir"
args=(sim -f "$filelist" --top "$top" --seed "$seed")
# Run four states when no module is named, since --two-state alone still runs two states
if [ -n "${duts// /}" ]; then
  args+=(--two-state="random:$seed")
  for module in $duts; do
    args+=(--two-state-module "$module")
  done
fi

echo "poppy ${args[*]} $*"
output="$workdir/poppy.out"
poppy "${args[@]}" "$@" 2>&1 | tee "$output"
status=${PIPESTATUS[0]}

# A run-time report carries a Time line; without one the sources did not build
if [ "$status" -ne 0 ] && ! grep -qE '^[[:space:]]+Time: [0-9]+' "$output"; then
  echo "ERROR: the simulator did not build $top (exit $status)"
  exit 3
fi
exit "$status"
