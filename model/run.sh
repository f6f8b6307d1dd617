#!/bin/sh
# usage: model/run.sh [build folder], fails on any error or a run past five minutes
set -eu
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/model}
mkdir -p "$out"

for m in wb_msgs wb_commit_pipe; do
  rumur --quiet --threads 2 --output "$out/$m.c" "$root/model/$m.m"
  cc -O2 -mcx16 -o "$out/$m" "$out/$m.c" -lpthread
  start=$(date +%s)
  if ! timeout 300 "$out/$m" > "$out/$m.log" 2>&1 || ! grep -q "No error found" "$out/$m.log"; then
    echo "$m: FAILED, see $out/$m.log" >&2
    exit 1
  fi
  echo "$m: $(grep -o "[0-9]* states, [0-9]* rules fired" "$out/$m.log"), $(($(date +%s) - start)) s"
done
