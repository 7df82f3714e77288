#!/usr/bin/env bash
# Usage: dv/tb/run.sh [build folder]
# TESTS=regex selects entries by name, JOBS=n runs that many tests at once,
# OPT sets the C++ optimization (default -O1, which builds several times faster than -O2
# for about the same run time on this design).
# TOP_FILES="a.sv b.sv" replaces rtl/yl2.f and SVA_FILES replaces dv/sva/*.sv (bring-up only).
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${1:-$root/build/env}" && cd "${1:-$root/build/env}" && pwd)
list=$root/dv/tests/list.txt
known=$root/dv/tests/known_issues.txt
jobs=${JOBS:-$(nproc)}
filter=${TESTS:-.}

# parameter string to a full set and a folder name
expand_params() {
  local sets=512 pref=1 part=1 amo=1 iop=1 item
  local IFS=,
  for item in $1; do
    case $item in
      SETS=*) sets=${item#*=} ;;
      PREF_EN=*) pref=${item#*=} ;;
      PART_EN=*) part=${item#*=} ;;
      AMO_EN=*) amo=${item#*=} ;;
      IOP_EN=*) iop=${item#*=} ;;
      -|"") ;;
      *) echo "unknown parameter $item" >&2; return 1 ;;
    esac
  done
  echo "$sets $pref $part $amo $iop"
}

build_config() {
  local sets=$1 pref=$2 part=$3 amo=$4 iop=$5
  local dir=$build/s${sets}_p${pref}_w${part}_a${amo}_i${iop}
  local sources
  if [ -n "${TOP_FILES:-}" ]; then
    sources=$TOP_FILES
  else
    sources="-f rtl/yl2.f"
  fi
  rm -f "$dir/built"
  mkdir -p "$dir"
  echo "build $(basename "$dir")"
  (cd "$root" && verilator --binary --assert --timing --top-module tb_top \
    -j "$(nproc)" --Mdir "$dir/obj" -o sim \
    --timescale 1ns/1ps --x-initial unique --x-assign unique \
    -CFLAGS "${OPT:--O1}" -CFLAGS -Wno-unused-result \
    --output-split 4000 --output-split-cfuncs 400 \
    -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-PINCONNECTEMPTY \
    +incdir+rtl/include +incdir+dv/tb +incdir+dv/tests dv/tb/tb.vlt \
    -GSETS="$sets" -GPREF_EN="$pref" -GPART_EN="$part" -GAMO_EN="$amo" -GIOP_EN="$iop" \
    $sources \
    dv/tb/tb_pkg.sv dv/tb/tb_axi_mem.sv dv/tb/tb_l1.sv dv/tb/tb_top.sv \
    ${SVA_FILES:-dv/sva/*.sv} dv/model/yl2_ref.c) > "$dir/build.log" 2>&1
  local status=$?
  if [ $status -ne 0 ] || [ ! -x "$dir/obj/sim" ]; then
    echo "build of $(basename "$dir") failed, see $dir/build.log"
    grep -m 20 -E '%Error' "$dir/build.log"
    return 1
  fi
}

run_one() {
  local name=$1 params=$2 seed=$3 cycles=$4 dir=$5 log=$6
  timeout 3600 "$dir/obj/sim" +test="$name" +seed="$seed" +max_cycles="$cycles" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 > "$log" 2>&1
  if grep -q "^TEST $name seed $seed .* PASS" "$log"; then
    echo "PASS $name $params seed $seed"
  else
    echo "FAIL $name $params seed $seed ($log)"
  fi
}
export -f run_one

# entries: name, parameters, seed, max cycles
mapfile -t entries < <(grep -v -E '^\s*(#|$)' "$list" | awk -v f="$filter" '$1 ~ f')
declare -A configs=()
for entry in "${entries[@]}"; do
  read -r name params seed cycles <<< "$entry"
  set -- $(expand_params "$params") || exit 2
  configs["s${1}_p${2}_w${3}_a${4}_i${5}"]="$*"
done

# configurations are built side by side, because each build ends in a long
# single-threaded compile
for key in "${!configs[@]}"; do
  (build_config ${configs[$key]} && touch "$build/$key/built") &
done
wait

mkdir -p "$build/logs"
jobs_file=$build/jobs.txt
results=$build/results.txt
: > "$jobs_file"
: > "$results"
for entry in "${entries[@]}"; do
  read -r name params seed cycles <<< "$entry"
  set -- $(expand_params "$params")
  key="s${1}_p${2}_w${3}_a${4}_i${5}"
  log=$build/logs/${name}_${key}_${seed}.log
  if [ ! -f "$build/$key/built" ]; then
    echo "FAIL $name $params seed $seed (build failed)" | tee -a "$results"
  else
    echo "run_one $name $params $seed $cycles $build/$key $log" >> "$jobs_file"
  fi
done

xargs -P "$jobs" -I{} bash -c '{}' < "$jobs_file" | tee -a "$results"

failed=0
while read -r verdict name rest; do
  [ "$verdict" = FAIL ] || continue
  if grep -q -E "^$name(\s|$)" "$known" 2>/dev/null; then
    echo "known issue: $name"
  else
    failed=1
  fi
done < "$results"
echo "$(grep -c ^PASS "$results") passed, $(grep -c ^FAIL "$results") failed"
exit $failed
