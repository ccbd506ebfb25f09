#!/usr/bin/env bash
# Prove a synthesized unit netlist equal to its RTL
# usage: eqcheck.sh UNIT FILELIST MACRO_DIR SYNTH_DIR
set -u
unit=$1
filelist=$2
macro_dir=$3
synth_dir=$4
. "$(dirname "$0")/flist.sh"

top="ul_$unit"
[ "$unit" = top ] && top=ul_top
files=$(flist "$filelist") || exit 1
sources=()
for file in $files; do
  case "$file" in
    "$macro_dir"/*) ;;
    *) sources+=("$file") ;;
  esac
done

lib_dir="$FLOW_HOME/platforms/asap7/lib/NLDM"
libs=()
for group in AO INVBUF OA SIMPLE; do
  libs+=("$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -n 1)")
done
libs+=("$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done

# The checker wants its inputs one folder below where it runs
work="$synth_dir/eq"
mkdir -p "$work/in"
cp "$synth_dir/$top.v" "$work/in/net.v"

# Take the inner stages of the same synthesis run as hints
if [ ! -d "$synth_dir/stages" ]; then
  echo "eqcheck: missing $synth_dir/stages, synthesize with the stages kept"
  exit 1
fi
rm -rf "$work/in/st"
cp -r "$synth_dir/stages" "$work/in/st"
gatesyn ref --top "$top" "${lib_args[@]}" -o "$work/in/ref.v" --findings "$work/in/findings.txt" \
  "${sources[@]}" >"$work/ref.log" 2>&1 || { cat "$work/ref.log"; exit 1; }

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
budget_wall_s: 1800
JOB

echo "eqcheck: $top"
(cd "$work" && eqcheck --config job.yaml) >"$work/eqcheck.log" 2>&1
status=$?
tail -n 15 "$work/eqcheck.log"
echo "eqcheck: $top exit $status (0 means equivalent)"
exit $status
