#!/bin/sh
# Build and run the SecY Murphi models with rumur, each with a five-minute limit.
set -e
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${MODEL_BUILD:-$root/build/murphi}
mkdir -p "$out"
status=0
for model in secy_messages secy_rx_pipeline; do
  echo "model $model: generating checker"
  rumur --deadlock-detection stuck "$root/dv/murphi/$model.m" --output "$out/$model.c"
  echo "model $model: compiling"
  cc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread
  echo "model $model: checking"
  if timeout 300 "$out/$model" > "$out/$model.log" 2>&1; then
    tail -n 3 "$out/$model.log"
    echo "model $model: PASSED"
  else
    tail -n 20 "$out/$model.log"
    echo "model $model: FAILED"
    status=1
  fi
done
exit $status
