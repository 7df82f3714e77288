#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-$root/build/model}
mkdir -p "$build"

if ! command -v rumur >/dev/null 2>&1; then
  apt-get update
  apt-get install -y rumur
fi

# the pipeline models are explored to a depth of 30 steps
declare -A bound=([yl2_msg]=0 [yl2_pipe]=30 [yl2_pipe_restage]=30)

status=0
for model in ${MODELS:-yl2_msg yl2_pipe yl2_pipe_restage}; do
  rumur --deadlock-detection stuck --bound "${bound[$model]}" \
    --output "$build/$model.c" "$root/model/$model.m"
  cc -std=c11 -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread

  start=$(date +%s)
  if "$build/$model" >"$build/$model.log" 2>&1; then
    result=pass
  else
    result=FAIL
    status=1
  fi
  seconds=$(( $(date +%s) - start ))

  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$build/$model.log" | tail -n 1)
  echo "$model: $result, ${states:-unknown} states, ${seconds} s (log in $build/$model.log)"

  if [ "$result" = FAIL ]; then
    grep -m 3 -E 'failed|error|deadlock|undefined|out-of-range' "$build/$model.log" || true
  fi
done

exit $status
