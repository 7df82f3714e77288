#!/usr/bin/env bash
# Usage: dv/tb/run.sh [build folder]
# LIST=file picks the test list (default dv/tests/list.txt), TESTS=regex selects entries by
# name, JOBS=n runs that many tests at once, BUILD_JOBS=n shares n compile jobs among the
# configurations, OPT sets the C++ optimization of the code that runs every cycle (default -O1)
# and OPT_SLOW that of the code that runs once (default -O0).
# TOP_FILES="a.sv b.sv" replaces rtl/yl2.f and SVA_FILES replaces dv/sva/*.sv (bring-up only).
# COVERAGE=1 builds with line and user coverage and the cover points of dv/cov, and each run
# writes its data to cov/NAME_CONFIG_SEED.dat in the build folder.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${1:-$root/build/env}" && cd "${1:-$root/build/env}" && pwd)
list=${LIST:-$root/dv/tests/list.txt}
known=$root/dv/tests/known_issues.txt
jobs=${JOBS:-$(nproc)}
build_jobs=${BUILD_JOBS:-$(nproc)}
filter=${TESTS:-.}
opt_fast=${OPT:--O1}
opt_slow=${OPT_SLOW:--O0}
coverage=${COVERAGE:-0}

# parameter string to a configuration name
config_of() {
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
  echo "s${sets}_p${pref}_w${part}_a${amo}_i${iop}"
}

sources() {
  if [ -n "${TOP_FILES:-}" ]; then
    echo "$TOP_FILES"
  else
    echo "-f rtl/yl2.f"
  fi
}

# agents and models in their folders, the package first
testbench_files() {
  (cd "$root" && ls dv/tb/*.sv | grep -v -x dv/tb/tb_pkg.sv)
}

# a model file included by another one is not compiled on its own
model_files() {
  local file
  for file in "$root"/dv/model/*.c; do
    grep -q -F "#include \"$(basename "$file")\"" "$root"/dv/model/*.c ||
      echo "dv/model/$(basename "$file")"
  done
}

# source files of a file list, nested lists included
list_files() {
  local line
  while read -r line || [ -n "$line" ]; do
    case $line in
      '' | '//'* | '#'* | +*) ;;
      -f\ *) list_files "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}

# every input of a build, so an unchanged configuration is not built again
source_digest() {
  local files
  files=$(cd "$root" && {
    if [ -n "${TOP_FILES:-}" ]; then echo "$TOP_FILES" | tr ' ' '\n'; else
      list_files rtl/yl2.f; fi
    ls rtl/include/* dv/tb/* dv/tests/*.svh dv/model/*.c ${SVA_FILES:-dv/sva/*.sv} dv/sva/*.svh
    [ "$coverage" = 1 ] && ls dv/cov/*.sv
  } | sort -u)
  (cd "$root" && cat $files 2>/dev/null; echo "$files $opt_fast $opt_slow $(sources)"
    [ "$coverage" = 1 ] && echo "${coverage_flags[*]}") | sha1sum | cut -d' ' -f1
}

# Only the coverage build reports combinational loops (UNOPTFLAT) through the miss entry index
# and the data line buffer take, a scheduling warning, so it is not made fatal there.
coverage_flags=()
if [ "$coverage" = 1 ]; then
  coverage_flags=(--coverage-line --coverage-user -Wno-UNOPTFLAT $(cd "$root" && ls dv/cov/*.sv))
fi

build_config() {
  local key=$1 threads=$2
  local dir=$build/$key
  local sets pref part amo iop
  IFS=_ read -r sets pref part amo iop <<< "$key"
  if [ -f "$dir/built" ] && [ "$(cat "$dir/built")" = "$digest" ] && [ -x "$dir/obj/sim" ]; then
    echo "build $key is up to date"
    return 0
  fi
  rm -f "$dir/built"
  mkdir -p "$dir"
  echo "build $key"
  local start=$SECONDS
  # CPU-seconds come from GNU time where it is installed
  local timer=()
  [ -x /usr/bin/time ] && timer=(/usr/bin/time -f "%e %U %S %M" -o "$dir/time.txt")
  rm -f "$dir/time.txt"
  # groups outnumber the jobs so the large test coroutines spread over them, and the symbol
  # table pieces are compiled as one file (dv/tb/syms.mk)
  (cd "$root" && ${timer[@]+"${timer[@]}"} verilator --binary --assert --timing --top-module tb_top \
    -j "$threads" --output-groups $((threads * 2)) --Mdir "$dir/obj" -o sim \
    --timescale 1ns/1ps --x-initial unique --x-assign unique \
    -MAKEFLAGS "OPT_FAST=$opt_fast" -MAKEFLAGS "OPT_GLOBAL=$opt_fast" -MAKEFLAGS "OPT_SLOW=$opt_slow" \
    -MAKEFLAGS "VM_SUPPORT_SLOW=Vtb_top_syms__Slow" -MAKEFLAGS "-f $root/dv/tb/syms.mk" \
    -CFLAGS -Wno-unused-result \
    --output-split 4000 --output-split-cfuncs 400 \
    -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-PINCONNECTEMPTY \
    +incdir+rtl/include +incdir+dv/tb +incdir+dv/tests dv/tb/tb.vlt \
    -GSETS="${sets#s}" -GPREF_EN="${pref#p}" -GPART_EN="${part#w}" -GAMO_EN="${amo#a}" \
    -GIOP_EN="${iop#i}" \
    $(sources) \
    dv/tb/tb_pkg.sv $(testbench_files) \
    ${SVA_FILES:-dv/sva/*.sv} ${coverage_flags[@]+"${coverage_flags[@]}"} $(model_files)) \
    > "$dir/build.log" 2>&1
  local status=$?
  if [ $status -ne 0 ] || [ ! -x "$dir/obj/sim" ]; then
    echo "build of $key failed, see $dir/build.log"
    grep -m 20 -E '%Error' "$dir/build.log"
    return 1
  fi
  echo "$digest" > "$dir/built"
  local cpu
  cpu=$(awk '{printf "%d", $2 + $3}' "$dir/time.txt" 2>/dev/null)
  echo "build $key took $((SECONDS - start)) s, ${cpu:-?} CPU-seconds"
}

run_one() {
  local name=$1 params=$2 seed=$3 cycles=$4 dir=$5 log=$6
  local start=$SECONDS
  shift 6
  timeout 3600 "$dir/obj/sim" +test="$name" +seed="$seed" +max_cycles="$cycles" "$@" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 > "$log" 2>&1
  if grep -q "^TEST $name seed $seed .* PASS" "$log"; then
    echo "PASS $name $params seed $seed ($((SECONDS - start)) s)"
  else
    echo "FAIL $name $params seed $seed ($((SECONDS - start)) s, $log)"
  fi
}
export -f run_one

# entries: name, parameters, seed, cycle limit, then any plusargs
mapfile -t entries < <(grep -v -E '^\s*(#|$)' "$list" | awk -v f="$filter" '$1 ~ f')
declare -A configs=()
for entry in "${entries[@]}"; do
  read -r name params seed cycles extra <<< "$entry"
  key=$(config_of "$params") || exit 2
  configs[$key]=1
done

# configurations are built side by side and share the compile jobs, never more than there are
digest=$(source_digest)
count=${#configs[@]}
parallel=$(( count < build_jobs ? count : build_jobs ))
parallel=$(( parallel > 0 ? parallel : 1 ))
threads=$(( build_jobs / parallel > 0 ? build_jobs / parallel : 1 ))
for key in "${!configs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
  build_config "$key" "$threads" &
done
wait

mkdir -p "$build/logs"
# every entry's coverage file is listed, so a run that writes none is found by the report
if [ "$coverage" = 1 ]; then
  mkdir -p "$build/cov"
  : > "$build/cov/runs.txt"
fi
jobs_file=$build/jobs.txt
results=$build/results.txt
: > "$jobs_file"
: > "$results"
for entry in "${entries[@]}"; do
  read -r name params seed cycles extra <<< "$entry"
  key=$(config_of "$params")
  log=$build/logs/${name}_${key}_${seed}.log
  if [ "$coverage" = 1 ]; then
    cover=$build/cov/${name}_${key}_${seed}.dat
    rm -f "$cover"
    echo "$cover" >> "$build/cov/runs.txt"
    extra="${extra:-} +verilator+coverage+file+$cover"
  fi
  if [ ! -f "$build/$key/built" ]; then
    echo "FAIL $name $params seed $seed (build failed)" | tee -a "$results"
  else
    echo "run_one $name $params $seed $cycles $build/$key $log ${extra:-}" >> "$jobs_file"
  fi
done

xargs -P "$jobs" -I{} bash -c '{}' < "$jobs_file" | tee -a "$results"

# a failure is known only if name, configuration and seed all match an entry
failed=0
while read -r verdict name params word seed rest; do
  [ "$verdict" = FAIL ] || continue
  key=$(config_of "$params")
  matched=0
  while read -r known_name known_params known_seed reason; do
    [ "$known_name" = "$name" ] || continue
    [ "$known_seed" = "$seed" ] || continue
    [ "$(config_of "$known_params" 2>/dev/null)" = "$key" ] || continue
    matched=1
    break
  done < <(grep -v -E '^\s*(#|$)' "$known" 2>/dev/null)
  if [ $matched -eq 1 ]; then
    echo "known issue: $name $params seed $seed"
  else
    failed=1
  fi
done < "$results"
echo "$(grep -c ^PASS "$results") passed, $(grep -c ^FAIL "$results") failed"
exit $failed
