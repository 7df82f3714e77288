#!/usr/bin/env bash
# Usage: syn/pnr/run.sh UNIT [flow target] [run folder]
# Runs the OpenROAD flow on one bank unit at 128 sets, by default to the end
# (finish). A run folder that already holds finished stages goes on from the
# last of them, so the sources are copied only when the folder is new.
set -eu

unit=${1:?usage: run.sh UNIT [target] [run folder]}
target=${2:-finish}
root=$(cd "$(dirname "$0")/../.." && pwd)
run=$(realpath -m "${3:-$root/build/pnr_$unit}")
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"
src=$run/src

if [ ! -d "$src" ]; then
  mkdir -p "$src"
  cp -r "$root/rtl" "$root/syn" "$src/"
  git -C "$root" rev-parse --short HEAD >"$src/revision" 2>/dev/null || echo unknown >"$src/revision"
fi
echo "unit $unit, target $target, run $run, rtl from $(cat "$src/revision")"

expand() {
  local line
  while read -r line || [ -n "$line" ]; do
    case $line in
      '' | '#'* | +incdir+*) ;;
      -f\ *) expand "$src/${line#-f }" ;;
      *) echo "$src/$line" ;;
    esac
  done <"$1"
}
YL2_FILES=$( (expand "$src/rtl/yl2.f"; expand "$src/rtl/macro.f") | tr "\n" " ")
export YL2_SRC=$src YL2_FILES TMPDIR=/tmp

# The flow and every tool it starts run under one memory cap and two
# threads, because the machine is shared.
start=$(date +%s)
(
  ulimit -v "${PNR_MEMORY_KB:-10485760}"
  make -C "$FLOW_HOME" DESIGN_CONFIG="$src/syn/pnr/config.mk" UNIT="$unit" \
    WORK_HOME="$run/flow" NUM_CORES="${PNR_CORES:-2}" "$target"
) >>"$run/flow.log" 2>&1 || {
  tail -30 "$run/flow.log"
  echo "FAIL $unit at $target after $(($(date +%s) - start)) s (see $run/flow.log)"
  exit 1
}
echo "$unit reached $target in $(($(date +%s) - start)) s"
