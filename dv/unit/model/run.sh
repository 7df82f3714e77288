#!/usr/bin/env bash
# Reference model self-test. Usage: dv/unit/model/run.sh [build folder]
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(realpath -m "${1:-$root/build/model}")
mkdir -p "$build"
cd "$root" || exit 1

# svdpi.h comes with Verilator
include=$(verilator --getenv VERILATOR_ROOT)/include/vltstd
if ! gcc -O1 -Wall -Werror -I"$include" -o "$build/tb_ref" dv/unit/model/tb_ref.c dv/model/yl2_ref.c \
  >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "FAIL build (see $build/build.log)"
  exit 1
fi

timeout 60 "$build/tb_ref" >"$build/tb_ref.log" 2>&1
status=$?
grep -E "^(PASS|FAIL)" "$build/tb_ref.log"
# every case reports, so a crash or a missing verdict fails the run
cases=$(grep -c '\(atomic_behind_write\|io_case\|io_read_case\|directory_case\|memory_case\|flush_case\)("' dv/unit/model/tb_ref.c)
passed=$(grep -c "^PASS" "$build/tb_ref.log")
if [ $status -ne 0 ] || [ "$passed" -ne "$cases" ]; then
  echo "FAIL model self-test, $passed of $cases cases passed (see $build/tb_ref.log)"
  exit 1
fi
