#!/usr/bin/env bash
# Synthesizes the full design for ASAP7 with the Yosys step of the OpenROAD
# flow and times the netlist with OpenSTA at the slow corner.
# Usage: syn/run.sh [run folder]
set -eu

root=$(cd "$(dirname "$0")/.." && pwd)
run=$(realpath -m "${1:-$root/build/synth}")
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"

# Other edits may land while this runs, so the tree is copied first.
rm -rf "$run"
mkdir -p "$run/src"
cp -r "$root/rtl" "$root/syn" "$run/src/"
src=$run/src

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

start=$(date +%s)
make -C "$FLOW_HOME" DESIGN_CONFIG="$src/syn/config.mk" WORK_HOME="$run/flow" \
  "$run/flow/results/asap7/yl2/base/1_2_yosys.v" >"$run/flow.log" 2>&1 || {
  tail -30 "$run/flow.log"
  echo "FAIL synthesis (see $run/flow.log)"
  exit 1
}
echo "synthesis took $(($(date +%s) - start)) s"

netlist=$run/flow/results/asap7/yl2/base/1_2_yosys.v
stat=$run/flow/reports/asap7/yl2/base/synth_stat.txt
for file in "$netlist" "$stat"; do
  [ -s "$file" ] || { echo "FAIL missing $file"; exit 1; }
done

# slow corner libraries as the flow lists them
libs=$(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$src/syn/config.mk" WORK_HOME="$run/flow" \
  print-WC_LIB_FILES | sed -n "s/^WC_LIB_FILES: //p")
[ -n "$libs" ] || { echo "FAIL no slow corner libraries"; exit 1; }

YL2_NETLIST=$netlist YL2_SDC=$src/syn/constraint.sdc YL2_LIBS=$libs \
  sta -no_init -exit "$src/syn/sta.tcl" >"$run/sta.log" 2>&1 || {
  tail -30 "$run/sta.log"
  echo "FAIL timing (see $run/sta.log)"
  exit 1
}
grep -q "== worst path per path group" "$run/sta.log" && grep -q "^wns" "$run/sta.log" || {
  echo "FAIL timing report incomplete (see $run/sta.log)"
  exit 1
}

grep -E "Number of cells|Chip area" "$stat" | tail -2
grep -E "^(wns|tns)" "$run/sta.log"
awk '/== worst path per path group/,/== worst endpoints/' "$run/sta.log" |
  grep -E "^Startpoint|^Endpoint|^Path Group|slack"
