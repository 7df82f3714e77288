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

failed=0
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
