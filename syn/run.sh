#!/usr/bin/env bash
# Synthesizes the full design for ASAP7 with the Yosys step of the OpenROAD
# flow, buffers the netlist with OpenROAD and times it with OpenSTA at the
# slow corner.
# Usage: syn/run.sh [run folder]
# With SYNTH_RETIME=1 the netlist already in the run folder is buffered and
# timed again with the scripts of the tree, and Yosys is not run.
set -eu

root=$(cd "$(dirname "$0")/.." && pwd)
run=$(realpath -m "${1:-$root/build/synth}")
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"
src=$run/src
netlist=$run/flow/results/asap7/yl2/base/1_2_yosys.v
stat=$run/flow/reports/asap7/yl2/base/synth_stat.txt

# Other edits may land while this runs, so the sources are copied first,
# the RTL from a commit when SYNTH_COMMIT names one.
if [ -n "${SYNTH_RETIME:-}" ]; then
  for file in "$netlist" "$stat"; do
    [ -s "$file" ] || { echo "FAIL missing $file"; exit 1; }
  done
  rm -rf "$src/syn"
  echo "retiming the netlist in $run"
else
  rm -rf "$run"
  mkdir -p "$src"
  if [ -n "${SYNTH_COMMIT:-}" ]; then
    git -C "$root" archive "$SYNTH_COMMIT" rtl | tar -x -C "$src"
    echo "rtl from commit $(git -C "$root" rev-parse --short "$SYNTH_COMMIT")"
  else
    cp -r "$root/rtl" "$src/"
    echo "rtl from the working tree"
  fi
fi
cp -r "$root/syn" "$src/"

export TMPDIR=/tmp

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
export YL2_SRC=$src YL2_FILES

flow() {
  make -C "$FLOW_HOME" DESIGN_CONFIG="$src/syn/config.mk" WORK_HOME="$run/flow" "$@"
}

# Each tool runs under its own memory cap, so a blow-up stops the run
# instead of the machine.
if [ -z "${SYNTH_RETIME:-}" ]; then
  start=$(date +%s)
  (
    ulimit -v "${SYNTH_MEMORY_KB:-10485760}"
    flow "$netlist"
  ) >"$run/flow.log" 2>&1 || {
    tail -30 "$run/flow.log"
    echo "FAIL synthesis (see $run/flow.log)"
    exit 1
  }
  echo "synthesis took $(($(date +%s) - start)) s"
  for file in "$netlist" "$stat"; do
    [ -s "$file" ] || { echo "FAIL missing $file"; exit 1; }
  done
  grep -h "Peak memory" "$run"/flow/logs/asap7/yl2/base/1_*_yosys*.log || true
fi

# totals of the top module, submodules included
synth_cells=$(awk '/=== design hierarchy ===/ { top = 1 }
  top && $3 == "cells" && $1 ~ /^[0-9]+$/ { print $1; exit }' "$stat")
synth_area=$(sed -n "s/^ *Chip area for top module '.yl2_top': *//p" "$stat")
[ -n "$synth_cells" ] && [ -n "$synth_area" ] || {
  echo "FAIL no cell count or area in $stat"
  exit 1
}

# slow corner libraries, LEF views and excluded cells as the flow lists them
setting() {
  flow -s "print-$1" | sed -n "s/^$1: //p"
}
libs=$(setting WC_LIB_FILES)
lefs="$(setting TECH_LEF) $(setting SC_LEF) $(setting ADDITIONAL_LEFS)"
dont_use=$(setting DONT_USE_CELLS)
[ -n "$libs" ] && [ -n "$dont_use" ] || {
  echo "FAIL no slow corner libraries or excluded cells"
  exit 1
}

buffered=$run/buffered.v
start=$(date +%s)
(
  ulimit -v "${TIMING_MEMORY_KB:-16777216}"
  YL2_NETLIST=$netlist YL2_SDC=$src/syn/constraint.sdc YL2_LIBS=$libs \
    YL2_LEFS=$lefs YL2_DONT_USE=$dont_use YL2_BUFFERED=$buffered \
    openroad -no_init -exit "$src/syn/buffer.tcl"
) >"$run/buffer.log" 2>&1 && [ -s "$buffered" ] || {
  tail -30 "$run/buffer.log"
  echo "FAIL buffering (see $run/buffer.log)"
  exit 1
}
echo "buffering took $(($(date +%s) - start)) s"

report=$run/sta.log
start=$(date +%s)
(
  ulimit -v "${TIMING_MEMORY_KB:-16777216}"
  YL2_NETLIST=$buffered YL2_SDC=$src/syn/constraint.sdc YL2_LIBS=$libs \
    sta -no_init -exit "$src/syn/sta.tcl"
) >"$report" 2>&1 || {
  tail -30 "$report"
  echo "FAIL timing (see $report)"
  exit 1
}
echo "timing took $(($(date +%s) - start)) s"

# every figure must be in the report
number='-?[0-9]+(\.[0-9]+)?'
missing=0
need() {
  grep -Eq "$1" "$report" || {
    echo "FAIL timing report has no $2"
    missing=1
  }
}
need "^cells [0-9]+$" "cell count"
need "^macros [0-9]+$" "macro count"
need "^area $number$" "area"
for group in reg2reg reg2ram ram2reg ram2ram in2reg in2ram reg2out ram2out in2out; do
  need "^group $group +wns +($number|none) tns +($number|none) failing [0-9]+$" \
    "slack of path group $group"
done
need "^design wns $number tns $number$" "design slack"
for rank in 1 2 3 4 5 6 7 8 9 10; do
  need "^path $rank slack $number from [^ ]+ to [^ ]+$" "path $rank"
done
need "^== worst path per path group" "path group report"
need "slack \((MET|VIOLATED)\)" "full path"
[ "$missing" = 0 ] || {
  echo "see $report"
  exit 1
}

echo "yosys cells $synth_cells area $synth_area"
grep -E "^(cells|macros|area|group|design|path) " "$report"
