#!/usr/bin/env bash
# Murphi model runs
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/model}
limit=300

# Check tools and models
if ! command -v rumur >/dev/null; then
  echo "model: FAILED, rumur is not installed (apt-get install rumur)" >&2
  exit 1
fi
shopt -s nullglob
models=("$root"/model/*.m)
if [ ${#models[@]} -eq 0 ]; then
  echo "model: FAILED, no Murphi model in $root/model" >&2
  exit 1
fi
mkdir -p "$out"

# Generate, compile and run each model
for model in "${models[@]}"; do
  name=$(basename "$model" .m)
  echo "model: $name, generating"
  rumur --output "$out/$name.c" "$model"
  echo "model: $name, compiling"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  echo "model: $name, checking (limit ${limit} s)"
  status=0
  timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1 || status=$?
  tail -n 15 "$out/$name.log"
  if [ "$status" -eq 124 ]; then
    echo "model: FAILED, $name ran past $limit s" >&2
    exit 1
  elif [ "$status" -ne 0 ]; then
    echo "model: FAILED, $name exited with $status (log $out/$name.log)" >&2
    exit 1
  fi
  echo "model: $name passed"
done
echo "model: ${#models[@]} models passed"
