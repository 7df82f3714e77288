#!/usr/bin/env bash
# yl2_mem unit test. Usage: dv/unit/mem/run.sh [build folder]
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(realpath -m "${1:-$root/build/lib/mem}")
cd "$root" || exit 1

# COVERAGE=1 adds line coverage and keeps one data file per run in cov/ of the build folder
cover=()
if [ "${COVERAGE:-0}" = 1 ]; then
  cover=(--coverage-line -Wno-UNOPTFLAT)
  mkdir -p "$build/cov"
fi
failures=0
sources=(dv/unit/mem/tb_mem.sv dv/unit/mem/axi_mem_slave.sv rtl/bank/yl2_mem.v
  rtl/lib/yl2_fifo.v rtl/lib/yl2_rr_arb.v rtl/lib/yl2_ram_1r1w.v
  dv/sva/yl2_mem_sva.sv dv/sva/yl2_fifo_sva.sv dv/sva/yl2_rr_arb_sva.sv)

# the testbench relies on SystemVerilog integer promotion
verilate=(verilator --binary -j 2 --output-groups 0 -CFLAGS -O0 --assert --timing --x-assign unique --x-initial unique
  -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Irtl/include --top-module tb_mem)

run() {
  local name=$1
  shift
  local dir="$build/$name"
  rm -rf "$dir"
  mkdir -p "$dir"
  # CPU-seconds of the build come from GNU time where it is installed
  local timer=()
  [ -x /usr/bin/time ] && timer=(/usr/bin/time -f "%e %U %S" -o "$dir/build.time")
  if ! ${timer[@]+"${timer[@]}"} "${verilate[@]}" ${cover[@]+"${cover[@]}"} "$@" -Mdir "$dir/obj" -o tb "${sources[@]}" \
    >"$dir/build.log" 2>&1; then
    echo "FAIL $name (see $dir/build.log)"
    failures=$((failures + 1))
    if [ -n "${FAIL_FAST:-}" ]; then exit 1; fi
    return
  fi
  local seed
  for seed in 11 12 13; do
    "$dir/obj/tb" +verilator+seed+$seed +verilator+rand+reset+2 \
      ${cover[@]+"+verilator+coverage+file+$build/cov/${name}_$seed.dat"} >"$dir/sim_$seed.log" 2>&1
    if grep -q "^TEST PASSED" "$dir/sim_$seed.log" &&
      ! grep -qE "^%Error|Assertion failed" "$dir/sim_$seed.log"; then
      echo "PASS $name seed $seed"
    else
      echo "FAIL $name seed $seed (see $dir/sim_$seed.log)"
      failures=$((failures + 1))
      if [ -n "${FAIL_FAST:-}" ]; then exit 1; fi
    fi
  done
}

run mem
run mem_macro +define+YL2_SYNTH rtl/macro/fakeregfile_128x64.v

[ $failures -eq 0 ]
