#!/usr/bin/env bash
# Run the GCM proofs; the work folders go under the folder given (default build/formal/gcm)
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/formal/gcm}
mkdir -p "$out"
out=$(cd "$out" && pwd)

status=0
for proof in gcm_sbox gcm_kara16; do
  echo "formal: $proof"
  # Copy the job so its relative file paths resolve from the copy
  sed "s#^\.\./\.\./\.\./#$here/../../../#; s#^\(ul_[a-z0-9_]*_prop\.sv\)#$here/\1#" \
    "$here/$proof.sby" > "$out/$proof.sby"
  if ! (cd "$out" && sby -f "$proof.sby" > "$proof.log" 2>&1); then
    echo "formal: $proof did not pass, see $out/$proof.log"
    status=1
    continue
  fi
  if grep -q "DONE (PASS" "$out/$proof.log"; then
    echo "formal: $proof passed ($(grep -o '^depth [0-9]*' "$here/$proof.sby"))"
  else
    echo "formal: $proof gave no PASS line, see $out/$proof.log"
    status=1
  fi
done
exit $status
