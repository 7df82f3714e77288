#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$root/build/miss/mshr_smoke}
mkdir -p "$build"
cd "$root"

verilator --binary --assert --timing -j 0 -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb -Mdir "$build" -o tb \
  +incdir+rtl/include +incdir+dv/unit/mshr_smoke \
  rtl/lib/yl2_rr_arb.v rtl/lib/yl2_credit.v \
  rtl/bank/yl2_mshr.v rtl/bank/yl2_snoop.v \
  dv/sva/yl2_rr_arb_sva.sv dv/sva/yl2_credit_sva.sv \
  dv/sva/yl2_mshr_sva.sv dv/sva/yl2_snoop_sva.sv \
  dv/unit/mshr_smoke/tb.sv > "$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }

"$build/tb" +verilator+seed+1 +verilator+rand+reset+2 | tee "$build/run.log"
! grep -q -e '^FAIL' -e '%Error' -e 'Assertion failed' "$build/run.log"
