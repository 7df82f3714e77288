#!/usr/bin/env bash
# Usage: syn/run.sh [run folder]
# SYNTH_BANK_SETS=128 takes one bank alone at that set count instead of the
# full design. SYNTH_COMMIT takes the RTL from a commit. SYNTH_RETIME=1
# buffers and times the netlists already in the run folder again, and
# SYNTH_RETIME=sta only times the buffered netlists.
set -eu

root=$(cd "$(dirname "$0")/.." && pwd)
run=$(realpath -m "${1:-$root/build/synth}")
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"
src=$run/src
bank_sets=${SYNTH_BANK_SETS:-}

if [ -n "$bank_sets" ]; then
  parts="bank"
else
  parts="bank rest"
fi

netlist_of() {
  local top=yl2_bank
  [ "$1" = bank ] || top=yl2_top
  echo "$run/$1/results/asap7/$top/base/1_2_yosys.v"
}

# Other edits may land while this runs, so the sources are copied first,
# the RTL from a commit when SYNTH_COMMIT names one.
if [ -n "${SYNTH_RETIME:-}" ]; then
  for part in $parts; do
    [ -s "$(netlist_of "$part")" ] || {
      echo "FAIL missing $(netlist_of "$part")"
      exit 1
    }
  done
  rm -rf "$src/syn"
  echo "retiming the netlists in $run"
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
  make -C "$FLOW_HOME" DESIGN_CONFIG="$src/syn/config.mk" "$@"
}

elapsed() {
  echo "$1 took $(($(date +%s) - $2)) s"
}

# The bank is synthesized once, alone, and the rest of the design with the
# bank as a black box. Each Yosys run has its own memory cap.
synthesize() {
  local part=$1 top=yl2_top sets=${bank_sets:-512} boxes=yl2_bank
  local start
  start=$(date +%s)
  if [ "$part" = bank ]; then
    top=yl2_bank
    boxes=
  fi
  (
    ulimit -v "${SYNTH_MEMORY_KB:-6291456}"
    YL2_TOP=$top YL2_SETS=$sets YL2_BLACKBOXES=$boxes \
      flow WORK_HOME="$run/$part" "$(netlist_of "$part")"
  ) >"$run/$part.log" 2>&1 || {
    tail -20 "$run/$part.log"
    echo "FAIL synthesis of the $part (see $run/$part.log)"
    return 1
  }
  elapsed "synthesis of the $part" "$start"
  grep -h "Peak memory" "$run/$part/logs/asap7/$top/base/1_2_yosys.log" || true
}

if [ -z "${SYNTH_RETIME:-}" ]; then
  jobs_failed=0
  pids=
  for part in $parts; do
    synthesize "$part" &
    pids="$pids $!"
  done
  for pid in $pids; do
    wait "$pid" || jobs_failed=1
  done
  [ "$jobs_failed" = 0 ] || exit 1
fi

# Yosys cells and area of each part alone
for part in $parts; do
  stat=$(dirname "$(netlist_of "$part")")
  stat=${stat/results/reports}/synth_stat.txt
  cells=$(awk '/=== design hierarchy ===/ { top = 1 }
    top && $3 == "cells" && $1 ~ /^[0-9]+$/ { print $1; exit }' "$stat")
  area=$(sed -n "s/^ *Chip area for top module '.yl2_[a-z]*': *//p" "$stat")
  [ -n "$cells" ] && [ -n "$area" ] || {
    echo "FAIL no cell count or area in $stat"
    exit 1
  }
  echo "yosys $part cells $cells area $area"
done

# slow corner libraries, LEF views and excluded cells as the flow lists them
setting() {
  YL2_TOP=yl2_bank YL2_SETS=512 flow -s "print-$1" | sed -n "s/^$1: //p"
}
libs=$(setting WC_LIB_FILES)
lefs="$(setting TECH_LEF) $(setting SC_LEF) $(setting ADDITIONAL_LEFS)"
dont_use=$(setting DONT_USE_CELLS)
[ -n "$libs" ] && [ -n "$dont_use" ] || {
  echo "FAIL no slow corner libraries or excluded cells"
  exit 1
}

buffer() {
  local part=$1 top=yl2_top part_libs=$libs part_lefs=$lefs abstract=
  local start netlist
  start=$(date +%s)
  if [ "$part" = bank ]; then
    top=yl2_bank
    [ -n "$bank_sets" ] || abstract=$run/yl2_bank
  else
    part_libs="$libs $run/yl2_bank.lib"
    part_lefs="$lefs $run/yl2_bank.lef"
  fi
  netlist=$(netlist_of "$part")
  [ "$part" = bank ] || netlist=$run/rest.v
  (
    ulimit -v "${TIMING_MEMORY_KB:-6291456}"
    [ -z "$abstract" ] || export YL2_ABSTRACT=$abstract
    YL2_NETLIST=$netlist YL2_TOP=$top \
      YL2_SDC=$src/syn/constraint.sdc YL2_LIBS=$part_libs YL2_LEFS=$part_lefs \
      YL2_DONT_USE=$dont_use YL2_BUFFERED=$run/${part}_buffered.v \
      openroad -no_init -exit "$src/syn/buffer.tcl"
  ) >"$run/${part}_buffer.log" 2>&1 && [ -s "$run/${part}_buffered.v" ] || {
    tail -20 "$run/${part}_buffer.log"
    echo "FAIL buffering of the $part (see $run/${part}_buffer.log)"
    exit 1
  }
  elapsed "buffering of the $part" "$start"
}

# The rest is buffered around an abstract of the buffered bank. OpenSTA
# reads no parameter values, so those of the bank instances are dropped.
if [ -z "$bank_sets" ]; then
  awk '/^ *yl2_bank #\($/ { skip = 1; next }
    skip && /^ *\) / { sub(/^ *\)/, "  yl2_bank"); skip = 0 }
    !skip { print }' "$(netlist_of rest)" >"$run/rest.v"
  banks=$(grep -c '^ *yl2_bank ' "$run/rest.v" || true)
  [ "$banks" = 4 ] || {
    echo "FAIL $run/rest.v holds $banks bank instances instead of 4"
    exit 1
  }
fi

# buffered netlists of an earlier run are reused with SYNTH_RETIME=sta
for part in $parts; do
  if [ "${SYNTH_RETIME:-}" = sta ] && [ -s "$run/${part}_buffered.v" ]; then
    echo "buffered $part netlist reused"
  else
    buffer "$part"
  fi
done

# The full netlist is the rest of the design with the one bank module
# under it four times.
if [ -n "$bank_sets" ]; then
  top=yl2_bank
  netlist=$run/bank_buffered.v
  sta_memory=6291456
else
  top=yl2_top
  netlist=$run/full.v
  sta_memory=12582912
  cat "$run/rest_buffered.v" "$run/bank_buffered.v" >"$netlist"
  twice=$(sed -n 's/^module \([^ (]*\).*/\1/p' "$netlist" | sort | uniq -d)
  [ -z "$twice" ] || {
    echo "FAIL modules defined twice in $netlist: $twice"
    exit 1
  }
  banks=$(grep -c '^ *yl2_bank ' "$netlist" || true)
  [ "$banks" = 4 ] || {
    echo "FAIL $netlist holds $banks bank instances instead of 4"
    exit 1
  }
fi

report=$run/sta.log
start=$(date +%s)
(
  ulimit -v "${TIMING_MEMORY_KB:-$sta_memory}"
  YL2_NETLIST=$netlist YL2_TOP=$top YL2_SDC=$src/syn/constraint.sdc \
    YL2_LIBS=$libs YL2_PATHS=${SYNTH_PATHS:-20} \
    sta -no_init -exit "$src/syn/sta.tcl"
) >"$report" 2>&1 || {
  tail -30 "$report"
  echo "FAIL timing (see $report)"
  exit 1
}
elapsed timing "$start"

# every figure must be in the report
groups="reg2reg reg2ram ram2reg ram2ram in2reg in2ram reg2out ram2out in2out"
number='-?[0-9]+(\.[0-9]+)?'
line_end="from [^ ]+ to [^ ]+ through .+$"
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
for group in $groups; do
  need "^group $group +wns +($number|none) tns +($number|none) failing [0-9]+$" \
    "slack of path group $group"
done
need "^design wns $number tns $number$" "design slack"
need "^path 1 slack $number $line_end" "worst path"
need "^== worst path per path group in full" "path group report"
need "slack \((MET|VIOLATED)\)" "full path"
for group in $groups; do
  if ! grep -Eq "^group $group +wns none" "$report"; then
    need "^$group 1 slack $number $line_end" "worst path of $group"
  fi
done
[ "$missing" = 0 ] || {
  echo "see $report"
  exit 1
}

grep -E "^(cells|macros|area|group|design|path) " "$report"
echo "worst paths per path group"
for group in $groups; do
  grep -E "^$group [0-9]+ slack " "$report" || true
done
