#!/usr/bin/env bash
# Read the whole design and refuse latches, loops, undriven and multiply driven nets
# usage: elab.sh FILELIST TOP MACRO_DIR LOGDIR
set -u
filelist=$1
top=$2
macro_dir=$3
logdir=$4
. "$(dirname "$0")/flist.sh"

mkdir -p "$logdir"
files=$(flist "$filelist") || exit 1

# Macro models are trusted black boxes, everything else is judged
ours=()
sources=()
for file in $files; do
  case "$file" in
    "$macro_dir"/*) ours+=(--ours "$file") ;;
    *) sources+=("$file") ;;
  esac
done

echo "elab: ${#sources[@]} sources, ${#ours[@]} macro models, top $top"
gatesyn lint --top "$top" --rules chip --no-latches --portable --lists "$logdir/" \
  "${ours[@]}" "${sources[@]}" >"$logdir/elab.log" 2>&1
status=$?
cat "$logdir/elab.log"
if [ $status -ne 0 ]; then
  echo "elab: FAILED (exit $status), log in $logdir/elab.log"
  exit 1
fi
echo "elab: passed"
