#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$(mkdir -p "${1:-$root/build/fabric}" && cd "${1:-$root/build/fabric}" && pwd)
cd "$root"
# COVERAGE=1 adds line coverage and keeps one data file per run in cov/ of the build folder
cover=()
if [ "${COVERAGE:-0}" = 1 ]; then
  cover=(--coverage-line -Wno-UNOPTFLAT)
  mkdir -p "$out/cov"
fi

fabric_sources=(
  dv/unit/fabric/tb_fabric_pkg.sv
  rtl/lib/yl2_fifo.v
  rtl/lib/yl2_rr_arb.v
  rtl/lib/yl2_credit.v
  rtl/lib/yl2_rst_sync.v
  rtl/fabric/yl2_xbar_lane.v
  rtl/fabric/yl2_xbar.v
  rtl/fabric/yl2_cport_rec.v
  rtl/fabric/yl2_cport.v
  rtl/fabric/yl2_pref.v
  rtl/fabric/yl2_iop_decerr.v
  rtl/csr/yl2_csr_errlog.v
  rtl/csr/yl2_csr_count.v
  rtl/csr/yl2_csr.v
  rtl/yl2_top.v
  dv/unit/fabric/tb_bank.sv
  dv/unit/fabric/tb_fabric.sv
  dv/sva/yl2_fifo_sva.sv
  dv/sva/yl2_credit_sva.sv
  dv/sva/yl2_rr_arb_sva.sv
  dv/sva/yl2_xbar_sva.sv
  dv/sva/yl2_cport_sva.sv
  dv/sva/yl2_pref_sva.sv
  dv/sva/yl2_xbar_formal_sva.sv
)

iop_sources=(
  rtl/lib/yl2_fifo.v
  rtl/lib/yl2_rr_arb.v
  rtl/lib/yl2_credit.v
  rtl/lib/yl2_ram_1r1w.v
  rtl/iop/yl2_iop_beat.v
  rtl/iop/yl2_iop_check.v
  rtl/iop/yl2_iop_table.v
  rtl/iop/yl2_iop_rd.v
  rtl/iop/yl2_iop_wr.v
  rtl/iop/yl2_iop_issue.v
  rtl/iop/yl2_iop_gnt.v
  rtl/iop/yl2_iop.v
  dv/unit/fabric/tb_iop.sv
  dv/sva/yl2_fifo_sva.sv
  dv/sva/yl2_credit_sva.sv
  dv/sva/yl2_rr_arb_sva.sv
  dv/sva/yl2_iop_sva.sv
  dv/sva/yl2_iop_formal_sva.sv
)

fabric_tests=(
  "csr 1 0"
  "random 1 20000"
  "random 2 20000"
  "random 3 50000"
  "rr 1 20000"
  "rr 2 20000"
  "window 1 0"
  "window_full 1 0"
  "io 1 0"
  "pf_withdraw 1 0"
  "pf_withdraw 2 0"
)

# the same bench with the prefetcher left out
nopf_tests=(
  "random 4 20000"
  "csr 2 0"
)

# the I/O port alone, against a bank model and a byte reference
iop_tests=(
  "directed 1"
  "random 1"
  "random 2"
)

# BENCHES names the benches to build and run (fabric, nopf, iop), all by default
benches=" ${BENCHES:-fabric nopf iop} "
for bench in $benches; do
  case $bench in
    fabric | nopf | iop) ;;
    *)
      echo "FAIL unknown bench $bench"
      exit 2
      ;;
  esac
done

# CPU-seconds of each build come from GNU time where it is installed. OPT_SLOW is left empty,
# which is -O0 as well, because two precompiled headers made by one command share a ccache entry
# that holds only one of them, and every file built on the other misses on the next build.
build_bench() {
  local name=$1 top=$2
  shift 2
  local timer=()
  [ -x /usr/bin/time ] && timer=(/usr/bin/time -f "%e %U %S" -o "$out/${name}_build.time")
  ${timer[@]+"${timer[@]}"} verilator --binary --assert --timing --x-initial unique \
    --top-module "$top" +incdir+rtl/include \
    --Mdir "$out/${name}_obj" -o "$top" --build-jobs 2 --output-groups 0 \
    -MAKEFLAGS "OPT_FAST=${OPT:--O0}" -MAKEFLAGS "OPT_GLOBAL=${OPT:--O0}" \
    ${cover[@]+"${cover[@]}"} "$@" > "$out/${name}_build.log" 2>&1
}

declare -A build_pid=()
launch() {
  case $1 in
    fabric) build_bench fabric tb_fabric "${fabric_sources[@]}" & ;;
    nopf) build_bench nopf tb_fabric -GPREF_EN=0 "${fabric_sources[@]}" & ;;
    iop) build_bench iop tb_iop "${iop_sources[@]}" & ;;
  esac
  build_pid[$1]=$!
}

# with FAIL_FAST a bench is built only when its cases come up, so nothing is left running
await() {
  [ -n "${build_pid[$1]:-}" ] || launch "$1"
  if ! wait "${build_pid[$1]}"; then
    tail -30 "$out/$1_build.log"
    echo "FAIL $1 build"
    exit 1
  fi
}

if [ -z "${FAIL_FAST:-}" ]; then
  for bench in $benches; do
    launch "$bench"
  done
fi

failed=0
verdict() {
  if [ "$1" -eq 0 ]; then
    echo "PASS $2"
  else
    echo "FAIL $2 (see $3)"
    failed=1
    if [ -n "${FAIL_FAST:-}" ]; then exit 1; fi
  fi
}

run_fabric() {
  local bench=$1 prefix=$2 name seed cycles log rc
  shift 2
  await "$bench"
  for entry in "$@"; do
    read -r name seed cycles <<< "$entry"
    log="$out/${prefix}${name}_${seed}.log"
    rc=0
    "$out/${bench}_obj/tb_fabric" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +test="$name" +seed="$seed" +cycles="$cycles" \
      ${cover[@]+"+verilator+coverage+file+$out/cov/${bench}_${name}_$seed.dat"} > "$log" 2>&1 || rc=1
    grep -q "^PASS $name seed $seed" "$log" || rc=1
    verdict $rc "${bench} $name seed $seed" "$log"
  done
}

run_iop() {
  local name seed log rc
  await iop
  for entry in "${iop_tests[@]}"; do
    read -r name seed <<< "$entry"
    log="$out/iop_${name}_${seed}.log"
    rc=0
    "$out/iop_obj/tb_iop" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +test="$name" +seed="$seed" \
      ${cover[@]+"+verilator+coverage+file+$out/cov/iop_${name}_$seed.dat"} \
      > "$log" 2>&1 || rc=1
    grep -q "^PASS iop $name seed $seed" "$log" || rc=1
    verdict $rc "iop $name seed $seed" "$log"
  done
}

for bench in $benches; do
  case $bench in
    fabric) run_fabric fabric "" "${fabric_tests[@]}" ;;
    nopf) run_fabric nopf nopf_ "${nopf_tests[@]}" ;;
    iop) run_iop ;;
  esac
done

exit $failed
