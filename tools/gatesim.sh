#!/usr/bin/env bash
# Run one top-level test on the synthesized netlist
# usage: gatesim.sh NETLIST FILELIST WORKDIR TEST SEED [+plusargs...]
# Registers start unknown: no random start state is given, and cell timing is off.
set -u
netlist=$1
filelist=$2
workdir=$3
test=$4
seed=$5
shift 5
threads=${GATESIM_THREADS:-1}

cell_dir="$FLOW_HOME/platforms/asap7/verilog/stdcell"
mkdir -p "$workdir"

# Check the inputs before the long build
for file in "$netlist" "$filelist"; do
  if [ ! -f "$file" ]; then
    echo "gatesim: ERROR: missing $file"
    exit 1
  fi
done
cells=("$cell_dir"/asap7sc7p5t_*_RVT_TT_*.v)
if [ ! -f "${cells[0]}" ]; then
  echo "gatesim: ERROR: no RVT cell models in $cell_dir"
  exit 1
fi

# List the cell models, the netlist and the testbench
list="$workdir/gate.f"
printf '%s\n' "${cells[@]}" "$cell_dir/empty.v" "$netlist" >"$list"
echo "-f $filelist" >>"$list"
echo "gatesim: $test seed $seed${*:+ $*} on $netlist ($(grep -c . "$list") list lines)"

# Build and run from X
start=$(date +%s)
poppy sim -f "$list" --top tb_top --seed "$seed" --threads "$threads" -nospecify \
  "+test_name=$test" "+out=$workdir/out" "$@" >"$workdir/sim.log" 2>&1
status=$?
elapsed=$(( $(date +%s) - start ))
grep -E "tb_gate_chk|TEST (PASSED|FAILED)|[Ee]rror|[Ff]atal" "$workdir/sim.log" | head -n 40
echo "gatesim: simulator exit $status after $elapsed s, log $workdir/sim.log"

# Pass only on a clean exit, the test's pass line and the checker's count
if [ $status -ne 0 ]; then
  echo "gatesim: FAILED (exit $status)"
  exit 1
fi
if ! grep -qx "[[:space:]]*TEST PASSED $test" "$workdir/sim.log"; then
  echo "gatesim: FAILED (no 'TEST PASSED $test' line)"
  exit 1
fi
if ! grep -qE "tb_gate_chk: [1-9][0-9]* cycles checked after reset" "$workdir/sim.log"; then
  echo "gatesim: FAILED (the control output check did not report)"
  exit 1
fi
echo "gatesim: passed in $elapsed s"
