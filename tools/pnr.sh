#!/usr/bin/env bash
# Place and route one synthesized unit with the stock flow on the router
# usage: pnr.sh UNIT SYN_DIR SYNTH_DIR OUTDIR
# NUM_CORES sets the router's threads (all cores by default).
set -u
unit=$1
syn_dir=$(realpath "$2")
synth_dir=$(realpath "$3")
outdir=$4

top="ul_$unit"
[ "$unit" = top ] && top=ul_top
netlist="$synth_dir/$top.v"
if [ ! -f "$netlist" ]; then
  echo "pnr: missing netlist $netlist"
  exit 1
fi

# Start from an empty folder, so that no report of an earlier run is read
rm -rf "$outdir"
mkdir -p "$outdir"
cd "$outdir" || exit 1

echo "pnr: $top in $outdir on ${NUM_CORES:-$(nproc)} cores"
start=$(date +%s)
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$syn_dir/config.mk" \
  DESIGN_NAME="$top" \
  SYNTH_NETLIST_FILES="$netlist" \
  OPENROAD_EXE="$(command -v laypnr)" \
  WORK_HOME="$PWD" \
  NUM_CORES="${NUM_CORES:-$(nproc)}" >pnr.log 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
echo "seconds $seconds" >runtime.txt
grep -E "^\[WARNING DRT-9910\]|Violations left:|^\[ERROR" pnr.log
echo "pnr: $top exit $status in $seconds s"
[ $status -eq 0 ] || { tail -n 20 pnr.log; exit $status; }

# Keep the routed netlist beside the run for the equivalence check
cp "results/asap7/$top/base/6_final.v" "$top.v" || exit 1

# Fail on router DRC violations, open nets, negative slack or missing reports
python3 "$syn_dir/pnr_table.py" --check --no-equivalence . || exit 1
