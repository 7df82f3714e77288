#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$(mkdir -p "${1:-$root/build/fabric}" && cd "${1:-$root/build/fabric}" && pwd)
cd "$root"

sources=(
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
)

verilator --binary --assert --timing --x-initial unique \
  --top-module tb_fabric +incdir+rtl/include \
  --Mdir "$out/obj" -o tb_fabric --build-jobs 2 -CFLAGS -O1 \
  "${sources[@]}" > "$out/build.log" 2>&1 || {
  tail -30 "$out/build.log"
  echo "FAIL fabric build"
  exit 1
}

tests=(
  "random 1 20000"
  "random 2 20000"
  "random 3 50000"
  "rr 1 20000"
  "rr 2 20000"
  "window 1 0"
  "window_full 1 0"
  "io 1 0"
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
)

# the I/O port alone, against a bank model and a byte reference
verilator --binary --assert --timing --x-initial unique \
  --top-module tb_iop +incdir+rtl/include \
  --Mdir "$out/iop_obj" -o tb_iop --build-jobs 2 -CFLAGS -O1 \
  "${iop_sources[@]}" > "$out/iop_build.log" 2>&1 || {
  tail -30 "$out/iop_build.log"
  echo "FAIL iop build"
  exit 1
}

iop_tests=(
  "directed 1"
  "random 1"
  "random 2"
)

failed=0
for entry in "${iop_tests[@]}"; do
  read -r name seed <<<"$entry"
  log="$out/iop_${name}_${seed}.log"
  if "$out/iop_obj/tb_iop" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +test="$name" +seed="$seed" > "$log" 2>&1 &&
    grep -q "^PASS iop $name seed $seed" "$log"; then
    echo "PASS iop $name seed $seed"
  else
    echo "FAIL iop $name seed $seed (see $log)"
    failed=1
  fi
done

for entry in "${tests[@]}"; do
  read -r name seed cycles <<<"$entry"
  log="$out/${name}_${seed}.log"
  if "$out/obj/tb_fabric" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +test="$name" +seed="$seed" +cycles="$cycles" > "$log" 2>&1 &&
    grep -q "^PASS $name seed $seed" "$log"; then
    echo "PASS fabric $name seed $seed"
  else
    echo "FAIL fabric $name seed $seed (see $log)"
    failed=1
  fi
done
exit $failed
