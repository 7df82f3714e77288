#!/usr/bin/env bash
# Prefetcher unit tests. Usage: dv/unit/pref/run.sh [build folder]
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(realpath -m "${1:-$root/build/pref}")
mkdir -p "$build"
cd "$root" || exit 1

tests="stride_pos1 stride_neg1 stride_pos3 stream_up stream_down random mixed stride_change lru
  disable degree_max throttle backpressure reset_mid"
seeds="1 2 3"
failures=0
# COVERAGE=1 adds line coverage and keeps one data file per run in cov/ of the build folder
cover=()
if [ "${COVERAGE:-0}" = 1 ]; then
  cover=(--coverage-line -Wno-UNOPTFLAT)
  mkdir -p "$build/cov"
fi

# CPU-seconds of the build come from GNU time where it is installed
timer=()
[ -x /usr/bin/time ] && timer=(/usr/bin/time -f "%e %U %S" -o "$build/build.time")
if ! ${timer[@]+"${timer[@]}"} verilator --binary --assert --timing -j 2 --output-groups 0 -CFLAGS -O0 -Wno-fatal -Wno-lint -Wno-style \
  +incdir+rtl/include --top-module tb_pref -Mdir "$build/obj" -o tb_pref ${cover[@]+"${cover[@]}"} \
  dv/unit/pref/pref_model.sv rtl/fabric/yl2_pref.v dv/unit/pref/tb_pref.sv >"$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo "FAIL build (see $build/build.log)"
  exit 1
fi

for test in $tests; do
  for seed in $seeds; do
    log="$build/${test}_$seed.log"
    timeout 600 "$build/obj/tb_pref" +test="$test" +seed="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 ${cover[@]+"+verilator+coverage+file+$build/cov/${test}_$seed.dat"} \
      >"$log" 2>&1
    if [ $? -eq 0 ] && grep -q "^PASS $test seed=$seed" "$log" && ! grep -qE "^FAIL|%Error|Assertion failed" "$log"; then
      echo "PASS $test seed $seed"
    else
      echo "FAIL $test seed $seed (see $log)"
      grep -m 3 -E "^FAIL|%Error|Assertion failed" "$log"
      failures=$((failures + 1))
      if [ -n "${FAIL_FAST:-}" ]; then exit 1; fi
    fi
  done
done

[ $failures -eq 0 ]
