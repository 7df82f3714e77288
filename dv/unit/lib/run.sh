#!/usr/bin/env bash
# Library unit tests. Usage: dv/unit/lib/run.sh [build folder]
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(realpath -m "${1:-$root/build/lib}")
mkdir -p "$build"
cd "$root" || exit 1

seed=11
failures=0
# COVERAGE=1 adds line coverage and keeps one data file per run in cov/ of the build folder
cover=()
if [ "${COVERAGE:-0}" = 1 ]; then
  cover=(--coverage-line -Wno-UNOPTFLAT)
  mkdir -p "$build/cov"
fi

verilate=(verilator --binary -j 2 --output-groups 0 -CFLAGS -O0 --assert --timing --x-assign unique --x-initial unique -Irtl/include)
lib=(rtl/lib/yl2_fifo.v rtl/lib/yl2_rr_arb.v rtl/lib/yl2_credit.v rtl/lib/yl2_rst_sync.v
  rtl/lib/yl2_secded_enc.v rtl/lib/yl2_secded_dec.v rtl/lib/yl2_secded_poison.v
  rtl/lib/yl2_ram_sp.v rtl/lib/yl2_ram_1r1w.v)
macros=(rtl/macro/fakeram7_2048x39.v rtl/macro/fakeregfile_128x64.v)
checkers=(dv/sva/yl2_fifo_sva.sv dv/sva/yl2_credit_sva.sv dv/sva/yl2_rr_arb_sva.sv)

report() {
  if [ "$2" -eq 0 ]; then
    echo "PASS $1"
  else
    echo "FAIL $1 (see $3)"
    failures=$((failures + 1))
    if [ -n "${FAIL_FAST:-}" ]; then exit 1; fi
  fi
}

# lint every module over the parameter sets in use
lint_one() {
  verilator --lint-only -Wall -Irtl/include "$@" >>"$build/lint.log" 2>&1
}
: >"$build/lint.log"
status=0
for depth in 1 2 3 4 5 16; do
  lint_one -GDEPTH=$depth rtl/lib/yl2_fifo.v || status=1
  lint_one -GMAX=$depth rtl/lib/yl2_credit.v || status=1
done
for n in 1 2 3 8 9; do
  lint_one -GN=$n rtl/lib/yl2_rr_arb.v || status=1
done
for code in 32:7 34:7 15:6 56:7 57:8; do
  for unit in enc dec poison; do
    lint_one -GDATA_W=${code%%:*} -GCHECK_W=${code##*:} --top-module yl2_secded_$unit \
      $(printf '%s\n' rtl/lib/yl2_secded_$unit.v rtl/lib/yl2_secded_enc.v | sort -u) || status=1
  done
done
for shape in 16:64 39:2048 50:300 39:5000 624:512 64:128; do
  for define in "" "+define+YL2_SYNTH"; do
    lint_one $define -GWIDTH=${shape%%:*} -GDEPTH=${shape##*:} --top-module yl2_ram_sp \
      rtl/lib/yl2_ram_sp.v "${macros[@]}" || status=1
    lint_one $define -GWIDTH=${shape%%:*} -GDEPTH=${shape##*:} --top-module yl2_ram_1r1w \
      rtl/lib/yl2_ram_1r1w.v "${macros[@]}" || status=1
  done
done
lint_one rtl/lib/yl2_rst_sync.v || status=1
# disable iff counts as a synchronous use of the reset
for unit in fifo credit rr_arb; do
  lint_one -Wno-SYNCASYNCNET --timing --top-module yl2_$unit rtl/lib/yl2_$unit.v dv/sva/yl2_${unit}_sva.sv ||
    status=1
done
for model in "${macros[@]}"; do
  lint_one "$model" || status=1
done
report lint $status "$build/lint.log"

# simulations
run_test() {
  local name=$1 top=$2
  shift 2
  local dir="$build/$name"
  rm -rf "$dir"
  mkdir -p "$dir"
  # CPU-seconds of the build come from GNU time where it is installed
  local timer=()
  [ -x /usr/bin/time ] && timer=(/usr/bin/time -f "%e %U %S" -o "$dir/build.time")
  if ! ${timer[@]+"${timer[@]}"} "${verilate[@]}" ${cover[@]+"${cover[@]}"} --top-module "$top" -Mdir "$dir/obj" -o tb "$@" \
    >"$dir/build.log" 2>&1; then
    report "$name" 1 "$dir/build.log"
    return
  fi
  "$dir/obj/tb" +verilator+seed+$seed +verilator+rand+reset+2 \
    ${cover[@]+"+verilator+coverage+file+$build/cov/$name.dat"} >"$dir/sim.log" 2>&1
  grep -q "^TEST PASSED" "$dir/sim.log" && ! grep -qE "^%Error|Assertion failed" "$dir/sim.log"
  report "$name" $? "$dir/sim.log"
}

run_test secded tb_secded dv/unit/lib/tb_secded.sv "${lib[@]}"
run_test fifo tb_fifo dv/unit/lib/tb_fifo.sv "${lib[@]}" "${checkers[@]}"
run_test rr_arb tb_rr_arb dv/unit/lib/tb_rr_arb.sv "${lib[@]}" "${checkers[@]}"
run_test credit tb_credit dv/unit/lib/tb_credit.sv "${lib[@]}" "${checkers[@]}"
run_test rst_sync tb_rst_sync dv/unit/lib/tb_rst_sync.sv "${lib[@]}"
run_test ram tb_ram dv/unit/lib/tb_ram.sv "${lib[@]}"
# the back door code is elaborated for the one-row placeholder array as well
run_test ram_macro tb_ram -Wno-WIDTHTRUNC +define+YL2_SYNTH dv/unit/lib/tb_ram.sv "${lib[@]}" "${macros[@]}"

# four-state run of the RAM wrappers, so unknown macro outputs are seen
run_icarus() {
  local name=$1
  shift
  local dir="$build/$name"
  rm -rf "$dir"
  mkdir -p "$dir"
  if ! iverilog -g2012 -o "$dir/tb.vvp" "$@" >"$dir/build.log" 2>&1; then
    report "$name" 1 "$dir/build.log"
    return
  fi
  vvp -n "$dir/tb.vvp" +seed=$seed >"$dir/sim.log" 2>&1
  grep -q "^TEST PASSED" "$dir/sim.log"
  report "$name" $? "$dir/sim.log"
}

run_icarus ram_icarus -s tb_ram dv/unit/lib/tb_ram.sv "${lib[@]}"
run_icarus ram_macro_icarus -DYL2_SYNTH -s tb_ram dv/unit/lib/tb_ram.sv "${lib[@]}" "${macros[@]}"

[ $failures -eq 0 ]
