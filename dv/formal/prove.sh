#!/usr/bin/env bash
# Run the proofs
# usage: prove.sh [BUILD_DIR] [PROOF...]
# FORMAL_JOBS sets how many proofs run at once (2 unless given)
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/formal}
[ $# -gt 0 ] && shift
mkdir -p "$out"
out=$(cd "$out" && pwd)
jobs_max=${FORMAL_JOBS:-2}

# Name, job file and time limit in seconds, longest first so that the short ones fill the
# other slot
proofs=(
  "gate10 gate/gate_10g.sby 1800"
  "gate gate/gate.sby 1800"
  "kara16 gcm/gcm_kara16.sby 1200"
  "pn secy_rx/pn.sby 600"
  "sbox gcm/gcm_sbox.sby 300"
)

# Run one proof and write its verdict line to NAME.verdict
run_proof() {
  local name=$1 job=$2 limit=$3
  local dir file log mode depth start status elapsed verdict
  dir=$here/$(dirname "$job")
  file=$(basename "$job")
  log=$out/$name/logfile.txt

  # Read the mode and depth the job states; sby proves to depth 20 when none is given
  mode=$(awk '$1 == "mode" {print $2}' "$dir/$file")
  depth=$(awk '$1 == "depth" {print $2}' "$dir/$file")
  depth=${depth:-20}

  # Run the job under its time limit
  echo "formal: $name started ($mode, depth $depth, limit $limit s)"
  rm -rf "${out:?}/$name" "$out/$name.verdict"
  start=$SECONDS
  (cd "$dir" && timeout --kill-after=30 "$limit" sby -f -d "$out/$name" "$file") \
    >"$out/$name.log" 2>&1
  status=$?
  elapsed=$(( SECONDS - start ))

  # Pass only on the tool's own PASS line
  verdict=$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' "$log" 2>/dev/null | tail -n 1)
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "formal: $name FAILED, time-out after $elapsed s (see $out/$name.log)"
  elif [ $status -ne 0 ] || [ "$verdict" != "DONE (PASS, rc=0)" ]; then
    echo "formal: $name FAILED in $elapsed s with exit $status and '${verdict:-no DONE line}'" \
      "(see $out/$name.log)"
  else
    echo "formal: $name passed in $elapsed s ($mode, depth $depth)"
  fi | tee "$out/$name.verdict"
}

# Start the chosen proofs, at most jobs_max at a time
chosen=()
for entry in "${proofs[@]}"; do
  read -r name job limit <<<"$entry"
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  chosen+=("$name")
  run_proof "$name" "$job" "$limit" &
done
wait

# Collect the verdicts; a proof without a verdict line failed
failed=()
for name in "${chosen[@]}"; do
  if ! grep -q "^formal: $name passed " "$out/$name.verdict" 2>/dev/null; then
    failed+=("$name")
  fi
done
for name in "$@"; do
  if [[ " ${chosen[*]} " != *" $name "* ]]; then
    failed+=("$name")
    echo "formal: $name FAILED, no such proof"
  fi
done

if [ ${#failed[@]} -ne 0 ]; then
  echo "formal: FAILED: ${failed[*]}"
  exit 1
fi
echo "formal: all proofs passed"
