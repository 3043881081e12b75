#!/bin/sh
set -eu

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${1:-build/model}
mkdir -p "$build_dir"

status=0
for model in cq_pipeline cq_messages; do
  rumur --output "$build_dir/$model.c" "$model_dir/$model.m"
  cc -O2 -mcx16 -o "$build_dir/$model" "$build_dir/$model.c" -lpthread
  log="$build_dir/$model.log"
  if timeout 300 "$build_dir/$model" >"$log" 2>&1; then
    grep -E 'states, .* rules fired' "$log" | sed "s/^[[:space:]]*/$model: /"
  else
    rc=$?
    if [ "$rc" -eq 124 ]; then
      echo "$model: ran past five minutes" >&2
    else
      echo "$model: failed, see $log" >&2
    fi
    status=1
  fi
done
exit $status
