#!/usr/bin/env bash
# Builds the yl2_data testbench in three configurations and runs every test.
# Usage: dv/unit/data/run.sh [build folder]
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/data}
mkdir -p "$out"
out=$(cd "$out" && pwd)
cd "$root"

rtl=(rtl/bank/yl2_data.v rtl/bank/yl2_data_ctl.v rtl/bank/yl2_data_lbuf.v rtl/bank/yl2_data_sub.v
     rtl/bank/yl2_data_alu.v rtl/lib/yl2_fifo.v rtl/lib/yl2_rr_arb.v rtl/lib/yl2_secded_enc.v rtl/lib/yl2_secded_dec.v
     rtl/lib/yl2_ram_sp.v rtl/lib/yl2_ram_1r1w.v)
status=0
# COVERAGE=1 adds line coverage and keeps one data file per run in cov/ of the build folder
cover=()
if [ "${COVERAGE:-0}" = 1 ]; then
  cover=(--coverage-line -Wno-UNOPTFLAT)
  mkdir -p "$out/cov"
fi

result() {
  if [ "$2" -eq 0 ]; then echo "PASS $1"; return; fi
  echo "FAIL $1"
  status=1
  [ -z "${FAIL_FAST:-}" ] || exit 1
}

# lint at the corners of the parameters
lint_rc=0
for params in "-GSETS=512 -GAMO_EN=1" "-GSETS=32 -GAMO_EN=0" "-GSETS=128 -GAMO_EN=1"; do
  # shellcheck disable=SC2086
  verilator --lint-only -Wall +incdir+rtl/include --top-module yl2_data $params "${rtl[@]}" \
    > "$out/lint.log" 2>&1 || { lint_rc=1; cat "$out/lint.log"; }
done
result lint $lint_rc

# CPU-seconds of each build come from GNU time where it is installed
build() {
  local name=$1
  shift
  local timer=()
  [ -x /usr/bin/time ] && timer=(/usr/bin/time -f "%e %U %S" -o "$out/build_$name.time")
  ${timer[@]+"${timer[@]}"} verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
    --build-jobs 2 --output-groups 0 -CFLAGS -O0 \
    +incdir+rtl/include --top-module tb_data -Mdir "$out/obj_$name" -o tb_data \
    ${cover[@]+"${cover[@]}"} "$@" \
    dv/unit/data/tb_data.sv dv/sva/yl2_data_sva.sv "${rtl[@]}" > "$out/build_$name.log" 2>&1
}

declare -A build_pid=()
launch() {
  case $1 in
    default) build default -GSETS=32 -GAMO_EN=1 & ;;
    sets512) build sets512 -GSETS=512 -GAMO_EN=1 & ;;
    noamo) build noamo -GSETS=32 -GAMO_EN=0 & ;;
  esac
  build_pid[$1]=$!
}

# with FAIL_FAST a configuration is built only when its cases come up, so nothing is left running
if [ -z "${FAIL_FAST:-}" ]; then
  for config in default sets512 noamo; do
    launch $config
  done
fi

run() {
  local config=$1 test=$2 seed=$3
  local log="$out/${config}_${test}_${seed}.log"
  timeout 1800 "$out/obj_$config/tb_data" +test="$test" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" \
    ${cover[@]+"+verilator+coverage+file+$out/cov/${config}_${test}_$seed.dat"} > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS" "$log"; then rc=0; else rc=1; tail -5 "$log"; fi
  result "$config/$test seed $seed" $rc
}

for config in default sets512 noamo; do
  [ -n "${build_pid[$config]:-}" ] || launch $config
  if ! wait "${build_pid[$config]}"; then
    tail -20 "$out/build_$config.log"
    result "$config/build" 1
    continue
  fi
  case $config in
    default)
      for test in order random ecc poison scrub atomic fullrate; do
        run default "$test" 1
      done
      run default random 7
      ;;
    sets512) run sets512 random 3 ;;
    noamo)
      run noamo random 5
      run noamo fullrate 5
      ;;
  esac
done

exit $status
