#!/usr/bin/env bash
# Synthesize one unit for ASAP7 at the slow corner
# usage: synth.sh UNIT FILELIST MACRO_DIR SYN_DIR OUTDIR
set -u
unit=$1
filelist=$2
macro_dir=$3
syn_dir=$4
outdir=$5
. "$(dirname "$0")/flist.sh"

top="ul_$unit"
[ "$unit" = top ] && top=ul_top
mkdir -p "$outdir"
files=$(flist "$filelist") || exit 1

# Macro models stay out: the macros come from their Liberty files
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
  libs+=(--lib "$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -n 1)")
done
libs+=(--lib "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
for macro in fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46; do
  libs+=(--lib "$lib_dir/$macro.lib")
done

echo "synth: $top from ${#sources[@]} sources"
start=$(date +%s)
gatesyn --top "$top" "${libs[@]}" --threads "$(nproc)" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$syn_dir/constraints.sdc" --same-polarity \
  -o "$outdir/$top.v" "${sources[@]}" >"$outdir/synth.log" 2>&1
status=$?
tail -n 30 "$outdir/synth.log"
echo "synth: $top exit $status in $(( $(date +%s) - start )) s, netlist $outdir/$top.v"
exit $status
