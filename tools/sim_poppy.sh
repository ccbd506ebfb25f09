#!/usr/bin/env bash
# Run one test on Poppy
# usage: sim_poppy.sh WORKDIR FILELIST TOP SEED "DUT MODULES" [+plusargs...]
# An empty module list runs the whole testbench in four states, with every register at X.
# Exit 0 on a clean run, 3 when the sources did not build, otherwise the simulator's code.
# SIM_CPU_LOCKS names the folder of the CPU claims that parallel runs share.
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

# List the CPUs that this run may use
allowed=$(awk '/^Cpus_allowed_list:/ {print $2}' /proc/self/status)
cpus=()
for range in ${allowed//,/ }; do
  for ((cpu = ${range%-*}; cpu <= ${range#*-}; cpu++)); do
    cpus+=("$cpu")
  done
done

# Hold Poppy to one CPU. It starts a worker thread for every CPU that it may use, and
# neither --threads 1 nor --build-threads 1 kept those workers from spending CPU time:
# a top-level test took about 20 CPU s on eight CPUs, 16 on two and 10 on one, and ran
# no longer on one. Each run claims a free CPU through a lock that it keeps until it
# ends, so that parallel runs spread over the CPUs, and takes a CPU picked by its process
# id when every CPU is claimed.
pin=()
if [ ${#cpus[@]} -gt 1 ] && command -v taskset >/dev/null && command -v flock >/dev/null; then
  locks=${SIM_CPU_LOCKS:-${TMPDIR:-/tmp}/sim-cpu-locks-$(id -u)}
  chosen=${cpus[$(($$ % ${#cpus[@]}))]}
  if mkdir -p "$locks" 2>/dev/null; then
    for cpu in "${cpus[@]}"; do
      exec 9>>"$locks/cpu$cpu" || continue
      if flock -n 9; then
        chosen=$cpu
        break
      fi
      exec 9>&-
    done
  fi
  pin=(taskset -c "$chosen")
elif [ ${#cpus[@]} -gt 1 ]; then
  echo "sim_poppy: taskset or flock is missing, so the run is not held to one CPU"
fi

echo "${pin[*]}${pin[*]:+ }poppy ${args[*]} $*"
output="$workdir/poppy.out"
"${pin[@]}" poppy "${args[@]}" "$@" 2>&1 | tee "$output"
status=${PIPESTATUS[0]}

# A run-time report carries a Time line; without one the sources did not build
if [ "$status" -ne 0 ] && ! grep -qE '^[[:space:]]+Time: [0-9]+' "$output"; then
  echo "ERROR: the simulator did not build $top (exit $status)"
  exit 3
fi
exit "$status"
