#!/usr/bin/env bash
# Synthesize one unit for ASAP7 at the slow corner
# usage: synth.sh UNIT FILELIST MACRO_DIR SYN_DIR OUTDIR
set -u
unit=$1
filelist=$2
macro_dir=$3
syn_dir=$4
outdir=$5
tools_dir=$(dirname "$0")
. "$tools_dir/flist.sh"

top="ul_$unit"
[ "$unit" = top ] && top=ul_top
mkdir -p "$outdir"
rm -f "$outdir/$top.v" "$outdir/row.txt"

# Leave the macro models out, because the macros come from their Liberty files
flist "$filelist" | grep -v "^$macro_dir/" >"$outdir/sources.txt" || exit 1

# List the slow-corner cells, macros last
lib_dir="$FLOW_HOME/platforms/asap7/lib/NLDM"
: >"$outdir/libs.txt"
for group in AO INVBUF OA SIMPLE; do
  ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -n 1 >>"$outdir/libs.txt"
done
echo "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" >>"$outdir/libs.txt"
for macro in fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46; do
  echo "$lib_dir/$macro.lib" >>"$outdir/libs.txt"
done

# Synthesize with the inner stages kept for the equivalence check
echo "synth: $top from $(wc -l <"$outdir/sources.txt") sources"
start=$(date +%s)
gatesyn "$tools_dir/synth.tcl" "$top" "$outdir" \
  "$syn_dir/constraints.sdc" "$outdir/sources.txt" "$outdir/libs.txt" stages \
  >"$outdir/synth.log" 2>&1
status=$?
grep -E "^(ERROR|Error|Warning)|FLOW-040" "$outdir/synth.log"
echo "synth: $top exit $status in $(( $(date +%s) - start )) s, netlist $outdir/$top.v"
[ $status -eq 0 ] || exit $status

# Add the unit to the summary table beside the unit folders
python3 "$tools_dir/synth_table.py" "$top" "$outdir" "$(dirname "$outdir")" || exit 1
