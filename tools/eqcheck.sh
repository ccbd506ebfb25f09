#!/usr/bin/env bash
# Prove a unit netlist equal to its RTL
# usage: eqcheck.sh UNIT FILELIST MACRO_DIR SYNTH_DIR [NETLIST [WORK_DIR]]
# NETLIST defaults to the synthesized netlist in SYNTH_DIR, WORK_DIR to SYNTH_DIR/eq.
set -u
unit=$1
filelist=$2
macro_dir=$3
synth_dir=$(realpath "$4")
. "$(dirname "$0")/flist.sh"

top="ul_$unit"
[ "$unit" = top ] && top=ul_top
netlist=${5:-$synth_dir/$top.v}
work=${6:-$synth_dir/eq}
mkdir -p "$work"
work=$(realpath "$work")
result="$work/result.txt"
rm -f "$result"

record() {
  echo "result $1" >"$result"
  echo "eqcheck: $top $1"
}

if [ ! -f "$netlist" ]; then
  echo "eqcheck: missing netlist $netlist"
  record "not run (missing netlist)"
  exit 1
fi

# Leave the macro models out, because both sides take the macros from Liberty
files=$(flist "$filelist") || { record "not run (file list)"; exit 1; }
sources=()
for file in $files; do
  case "$file" in
    "$macro_dir"/*) ;;
    *) sources+=("$(realpath "$file")") ;;
  esac
done

# Take the cell and macro libraries of the same synthesis run
if [ ! -s "$synth_dir/libs.txt" ]; then
  echo "eqcheck: missing $synth_dir/libs.txt"
  record "not run (library list)"
  exit 1
fi
mapfile -t libs <"$synth_dir/libs.txt"
lib_args=()
for lib in "${libs[@]}"; do
  if [ ! -f "$lib" ]; then
    echo "eqcheck: missing library $lib"
    record "not run (library)"
    exit 1
  fi
  lib_args+=(--lib "$lib")
done
echo "eqcheck: $top, $(wc -l <"$synth_dir/libs.txt") libraries, macros among them"

# The checker wants its inputs one folder below where it runs
rm -rf "$work/in"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"

# Take the inner stages of the same synthesis run as hints
if [ ! -d "$synth_dir/stages" ]; then
  echo "eqcheck: missing $synth_dir/stages, synthesize with the stages kept"
  record "not run (stages)"
  exit 1
fi
cp -r "$synth_dir/stages" "$work/in/st"

# Write the reference from the RTL
echo "eqcheck: reference of $top"
gatesyn ref --top "$top" "${lib_args[@]}" -o "$work/in/ref.v" --findings "$work/in/findings.txt" \
  "${sources[@]}" >"$work/ref.log" 2>&1 || { cat "$work/ref.log"; record "not run (reference)"; exit 1; }
if grep -qE "^(x|z|undriven|full_case|parallel_case|stop) " "$work/in/findings.txt"; then
  echo "eqcheck: findings that the check must know, in $work/in/findings.txt:"
  grep -E "^(x|z|undriven|full_case|parallel_case|stop) " "$work/in/findings.txt" | head -n 20
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 2
hints: ['in/st']
report_json: 'report.json'
budget_wall_s: ${EQ_BUDGET_S:-1800}
threads: ${NUM_CORES:-$(nproc)}
JOB

echo "eqcheck: proving $netlist"
start=$(date +%s)
(cd "$work" && eqcheck --config job.yaml) >"$work/eqcheck.log" 2>&1
status=$?
tail -n 15 "$work/eqcheck.log"
echo "eqcheck: $top exit $status in $(( $(date +%s) - start )) s (0 means equivalent)"
case $status in
  0) record "equivalent" ;;
  1) record "not equivalent" ;;
  2) record "no answer (exit 2)" ;;
  *) record "not run (exit $status)" ;;
esac
exit $status
