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
exit $status
