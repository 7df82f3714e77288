#!/bin/bash
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$root/build/unitverif/lookup}
mkdir -p "$build"
cd "$root"
# COVERAGE=1 adds line coverage and keeps one data file per run in cov/ of the build folder
cover=()
if [ "${COVERAGE:-0}" = 1 ]; then
  cover=(--coverage-line -Wno-UNOPTFLAT)
  mkdir -p "$build/cov"
fi

tests="mix same_line hit_drain credit_block wb_park tag_error rrpv_hazard few_entries flush_hot flush_idle scrub_rate victim_merge backdoor_move hold_absent one_way_writes held_first held_lost_state"
seeds="1 2 3"
# further seeds of single cases, each of which reaches a lost wake that the first three miss
extra="mix:34 mix:44 same_line:13"

# CPU-seconds of the build come from GNU time where it is installed
timer=()
[ -x /usr/bin/time ] && timer=(/usr/bin/time -f "%e %U %S" -o "$build/build.time")
${timer[@]+"${timer[@]}"} verilator --binary --assert --timing -j 2 --output-groups 0 -CFLAGS -O0 -Wno-fatal -Wno-lint -Wno-style \
  +incdir+rtl/include --top-module tb_lookup --Mdir "$build" -o tb_lookup \
  ${cover[@]+"${cover[@]}"} \
  rtl/lib/yl2_fifo.v rtl/lib/yl2_rr_arb.v rtl/lib/yl2_credit.v rtl/lib/yl2_ram_1r1w.v \
  rtl/lib/yl2_ram_sp.v rtl/lib/yl2_secded_enc.v rtl/lib/yl2_secded_dec.v \
  rtl/bank/yl2_repl.v rtl/bank/yl2_dir.v rtl/bank/yl2_tagpipe_slot.v rtl/bank/yl2_tagpipe_age.v \
  rtl/bank/yl2_tagpipe_pay.v rtl/bank/yl2_tagpipe_inq.v \
  rtl/bank/yl2_tagpipe_dec.v rtl/bank/yl2_tagpipe_svc.v rtl/bank/yl2_tagpipe_stage.v \
  rtl/bank/yl2_tagpipe.v \
  dv/sva/yl2_tagpipe_sva.sv dv/sva/yl2_tagpipe_inq_sva.sv dv/sva/yl2_dir_sva.sv dv/sva/yl2_repl_sva.sv \
  dv/sva/yl2_fifo_sva.sv dv/sva/yl2_rr_arb_sva.sv dv/sva/yl2_credit_sva.sv \
  dv/unit/lookup/tb_lookup.sv > "$build/build.log" 2>&1 ||
  { tail -40 "$build/build.log"; echo "FAIL: lookup build"; exit 1; }

passed=0
failed=0
runs=$(for t in $tests; do for s in $seeds; do echo "$t:$s"; done; done)
for run in $runs $extra; do
  t=${run%%:*}
  s=${run##*:}
  log="$build/$t.$s.log"
  timeout 900 "$build/tb_lookup" +test=$t +seed=$s +verilator+seed+$s +verilator+rand+reset+2 \
    ${cover[@]+"+verilator+coverage+file+$build/cov/$t.$s.dat"} > "$log" 2>&1
  if [ $? -eq 0 ] && grep -q "^PASS $t seed=$s" "$log" && ! grep -q '^FAIL\|%Error\|Assertion failed' "$log"; then
    echo "PASS: $t seed $s"
    passed=$((passed + 1))
  else
    echo "FAIL: $t seed $s"
    grep -m 5 '^FAIL\|%Error\|Assertion failed' "$log"
    failed=$((failed + 1))
    if [ -n "${FAIL_FAST:-}" ]; then exit 1; fi
  fi
done
echo "lookup: $passed passed, $failed failed"
[ $failed -eq 0 ]
