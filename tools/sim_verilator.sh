#!/usr/bin/env bash
# Build a testbench on Verilator once, then run one test on it
# usage: sim_verilator.sh WORKDIR FILELIST TOP SEED "DUT MODULES" [+plusargs...]
# Exit 0 on a clean run, 3 when the sources did not build, otherwise the run's code.
# SIM_BUILD_ONLY=1 stops after the build, SIM_BUILD_JOBS sets its parallel jobs and
# SIM_CONFIG names a Verilator configuration file that every build reads.
set -u
workdir=$1
filelist=$2
top=$3
seed=$4
shift 5

jobs=${SIM_BUILD_JOBS:-$(nproc)}
config=${SIM_CONFIG:-}

# Read the settings that a testbench folder keeps for Verilator
local_config=$(dirname "$filelist")/verilator.vlt
if [ -f "$local_config" ]; then
  config="$config $local_config"
fi
key=$(echo "$filelist $top $config" | md5sum | cut -c1-12)
objdir="build/verilator/$top-$key"
mkdir -p "$objdir" "$workdir"

# Build with line, branch and user coverage. The design is compiled at -O1, and the
# testbench and the constructors at -O0 (see testbench_opt.mk below). Keep the design at
# -O1, because -O2 and -Os took longer to compile and the tests ran no faster. The
# testbench code takes at most about a tenth of a test's run time, so it stays at -O0.
flags=(
  --binary --timing --assert
  --coverage-line --coverage-user
  -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique
  --output-split 100000 --output-split-cfuncs 1000 --output-groups 0
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1
)

# Share the compiled Verilator runtime between testbenches through the compiler cache
if command -v ccache >/dev/null 2>&1; then
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  flags+=(-MAKEFLAGS OBJCACHE=ccache)
fi

# Verilator folds the design into the root class, so every other class is testbench
# code. Its tests are inlined task by task into coroutines that gcc takes about five
# times longer to compile at -O1 than at -O0, and they were most of the build time.
# Compile those files at the slow code's level with the slow code's header. The
# variables are private so that the shared fast header is still built at -O1, and the
# output groups stay off, because a group would mix the two kinds of file.
testbench_make='TESTBENCH_OBJS := $(filter-out $(VM_PREFIX)___024root__%,$(VK_OBJS_FAST))
$(TESTBENCH_OBJS): private override OPT_FAST = $(OPT_SLOW)
$(TESTBENCH_OBJS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(TESTBENCH_OBJS): $(VK_PCH_H).slow.gch'

# Keep a binary whose options match and whose sources are older, whatever the job count
identity="${flags[*]} $testbench_make $config -f $filelist --top-module $top"
binary=$objdir/V$top
up_to_date() {
  [ -x "$binary" ] && [ -f "$objdir/V${top}__ver.d" ] || return 1
  [ "$(cat "$objdir/identity" 2>/dev/null)" = "$identity" ] || return 1
  local source
  for source in $(sed 's/^[^:]*://' "$objdir/V${top}__ver.d" | tr -d '\\'); do
    [ "$source" -nt "$binary" ] && return 1
  done
  return 0
}

# Rebuild under a lock so that tests of one testbench share the binary
(
  flock 9
  if up_to_date; then
    exit 0
  fi
  echo "verilator --binary -f $filelist --top-module $top -Mdir $objdir"
  start=$(date +%s)
  rm -f "$objdir/identity"
  printf '%s\n' "$testbench_make" >"$objdir/testbench_opt.mk"
  verilator "${flags[@]}" -MAKEFLAGS "--file=$(realpath "$objdir")/testbench_opt.mk" -j "$jobs" $config \
    -f "$filelist" --top-module "$top" -Mdir "$objdir" >"$objdir/build.log" 2>&1
  status=$?
  if [ $status -ne 0 ]; then
    tail -n 40 "$objdir/build.log"
    echo "ERROR: Verilator build failed for $top"
    exit 3
  fi
  echo "$identity" >"$objdir/identity"

  # Log the CPU time of the build and its compilers
  times >"$objdir/times"
  cpu=$(tail -n 1 "$objdir/times" | awk '{
    split($1, u, /[ms]/); split($2, s, /[ms]/); printf "%.0f", u[1] * 60 + u[2] + s[1] * 60 + s[2] }')
  echo "verilator: $top ready after $(( $(date +%s) - start )) s, build CPU $cpu s" \
    | tee -a "$objdir/build.log"
) 9>"$objdir.lock" || exit 3

if [ "${SIM_BUILD_ONLY:-0}" = 1 ]; then
  exit 0
fi

exec "$binary" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+coverage+file+"$workdir/coverage.dat" "$@"
