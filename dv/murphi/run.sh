#!/bin/sh
# Memory ordering model check

set -eu

root=$(cd "$(dirname "$0")/../.." && pwd)
out="$root/build/murphi"
limit=${MODEL_TIMEOUT:-600}
mkdir -p "$out"

# Build and check one model
check() {
  name=$1
  mode=$2
  echo "model $name: generating"
  rumur --deadlock-detection "$mode" --output "$out/$name.c" "$root/dv/murphi/$name.m"
  echo "model $name: compiling"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  echo "model $name: checking (log in $out/$name.log)"
  status=0
  timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1 || status=$?
  if [ "$status" -ne 0 ] || ! grep -q "No error found" "$out/$name.log"; then
    echo "model $name: FAILED (exit $status)"
    grep -A2 "error trace for" "$out/$name.log" || true
    return 1
  fi
  grep -E "states, .* rules fired" "$out/$name.log" | sed "s/^[[:space:]]*/model $name: /"
}

check sph_order_msgs stuck
check sph_order_pipe stuttering
echo "models: passed"
