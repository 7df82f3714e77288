#!/bin/bash
# Builds and runs the tagpipe smoke test. Optional argument: build folder.
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$root/build/lookup/smoke}
mkdir -p "$build"
cd "$root"
verilator --binary --assert --timing -j 0 -Wno-fatal -Wno-lint -Wno-style \
  +incdir+rtl/include --top-module tb --Mdir "$build" -o tb \
  rtl/lib/yl2_fifo.v rtl/lib/yl2_rr_arb.v rtl/lib/yl2_ram_1r1w.v \
  rtl/lib/yl2_secded_enc.v rtl/lib/yl2_secded_dec.v \
  rtl/bank/yl2_repl.v rtl/bank/yl2_dir.v rtl/bank/yl2_tagpipe_inq.v \
  rtl/bank/yl2_tagpipe_dec.v rtl/bank/yl2_tagpipe.v \
  dv/sva/yl2_tagpipe_sva.sv dv/sva/yl2_dir_sva.sv dv/sva/yl2_repl_sva.sv \
  dv/unit/tagpipe_smoke/mshr_standin.sv dv/unit/tagpipe_smoke/tb.sv > "$build/build.log" 2>&1 ||
  { tail -40 "$build/build.log"; echo "FAIL: tagpipe_smoke build"; exit 1; }
status=0
"$build/tb" +verilator+rand+reset+2 +verilator+seed+1 > "$build/run.log" 2>&1 || status=$?
if [ $status -ne 0 ] || grep -q '%Error\|^FAIL' "$build/run.log" || ! grep -q ' 0 failed$' "$build/run.log"; then
  tail -30 "$build/run.log"
  echo "FAIL: tagpipe_smoke"
  exit 1
fi
tail -2 "$build/run.log"
echo "PASS: tagpipe_smoke"
