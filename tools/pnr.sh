#!/usr/bin/env bash
# Place and route one synthesized unit with the stock flow on the router
# usage: pnr.sh UNIT SYN_DIR SYNTH_DIR OUTDIR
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
mkdir -p "$outdir"
cd "$outdir" || exit 1

echo "pnr: $top in $outdir"
start=$(date +%s)
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$syn_dir/config.mk" \
  DESIGN_NAME="$top" \
  SYNTH_NETLIST_FILES="$netlist" \
  OPENROAD_EXE="$(command -v laypnr)" \
  WORK_HOME="$PWD" \
  NUM_CORES="$(nproc)" >pnr.log 2>&1
status=$?
tail -n 20 pnr.log
echo "pnr: $top exit $status in $(( $(date +%s) - start )) s"
[ $status -eq 0 ] || exit $status

# Fail on router DRC violations or negative slack, and on missing reports
reports="logs/asap7/$top/base"
python3 - "$reports/5_2_route.json" "$reports/6_report.json" <<'PY' || exit 1
import json
import sys

route = json.load(open(sys.argv[1]))
finish = json.load(open(sys.argv[2]))
drc = route["detailedroute__route__drc_errors"]
setup = finish["finish__timing__setup__ws"]
hold = finish["finish__timing__hold__ws"]
print(f"pnr: router DRC violations {drc}, worst setup {setup:+.1f} ps, worst hold {hold:+.1f} ps")
sys.exit(0 if drc == 0 and setup >= 0 and hold >= 0 else 1)
PY
