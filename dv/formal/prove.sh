#!/usr/bin/env bash
# Run the proofs
# usage: prove.sh [BUILD_DIR] [PROOF...]
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/formal}
[ $# -gt 0 ] && shift
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Name, job file and time limit in seconds
proofs=(
  "sbox gcm/gcm_sbox.sby 300"
  "kara16 gcm/gcm_kara16.sby 1200"
  "pn secy_rx/pn.sby 600"
  "gate gate/gate.sby 1800"
  "gate10 gate/gate_10g.sby 1800"
)

failed=()
for entry in "${proofs[@]}"; do
  read -r name job limit <<<"$entry"
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  dir=$here/$(dirname "$job")
  file=$(basename "$job")
  log=$out/$name/logfile.txt

  # Read the mode and depth the job states; sby proves to depth 20 when none is given
  mode=$(awk '$1 == "mode" {print $2}' "$dir/$file")
  depth=$(awk '$1 == "depth" {print $2}' "$dir/$file")
  depth=${depth:-20}

  # Run the job under its time limit
  echo "formal: $name ($mode, depth $depth, limit $limit s)"
  rm -rf "${out:?}/$name"
  start=$SECONDS
  (cd "$dir" && timeout --kill-after=30 "$limit" sby -f -d "$out/$name" "$file") \
    >"$out/$name.log" 2>&1
  status=$?
  elapsed=$(( SECONDS - start ))

  # Pass only on the tool's own PASS line
  verdict=$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' "$log" 2>/dev/null | tail -n 1)
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "formal: $name FAILED, time-out after $elapsed s (see $out/$name.log)"
    failed+=("$name")
  elif [ $status -ne 0 ] || [ "$verdict" != "DONE (PASS, rc=0)" ]; then
    echo "formal: $name FAILED in $elapsed s with exit $status and '${verdict:-no DONE line}'" \
      "(see $out/$name.log)"
    failed+=("$name")
  else
    echo "formal: $name passed in $elapsed s ($mode, depth $depth)"
  fi
done

if [ ${#failed[@]} -ne 0 ]; then
  echo "formal: FAILED: ${failed[*]}"
  exit 1
fi
echo "formal: all proofs passed"
