#!/usr/bin/env bash
# Usage: syn/pnr/netlist.sh test|reset [run folder]
# Both checks use the yl2_snoop netlist of the layout flow's synthesis step,
# made at the 32 sets of the miss unit testbench.
set -u

check=${1:?usage: netlist.sh test|reset [run folder]}
root=$(cd "$(dirname "$0")/../.." && pwd)
run=$(realpath -m "${2:-$root/build/netlist_yl2_snoop}")
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"
sets=32
set_bits=5
netlist=$run/flow/results/asap7/yl2_snoop/base/1_2_yosys.v
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/*RVT*.v "$cells/empty.v" "$root"/rtl/macro/*.v)
cd "$root" || exit 1

if [ ! -s "$netlist" ]; then
  PNR_SETS=$sets bash syn/pnr/run.sh yl2_snoop synth "$run" || exit 1
fi
[ -s "$netlist" ] || { echo "FAIL missing $netlist"; exit 1; }
grep -q "^module yl2_snoop(" "$netlist" || { echo "FAIL no yl2_snoop in $netlist"; exit 1; }
# the set index width shows the set count the netlist was made at
grep -q "^  input \[$((set_bits - 1)):0\] ms_snp_set;" "$netlist" ||
  { echo "FAIL $netlist was not made at $sets sets"; exit 1; }

case $check in
  test)
    # The testbench sets SETS on the instance, so the parameter is declared
    # again in a copy of the netlist, where it changes nothing.
    mkdir -p "$run/test"
    sed "/^module yl2_snoop(/,/);/{/);/a\\
  parameter SETS = $sets;
}" "$netlist" >"$run/test/yl2_snoop.v"
    verilator --binary --assert --timing -j 2 -CFLAGS -O0 -Wno-fatal -Wno-lint -Wno-style \
      +incdir+rtl/include --top-module tb_miss --Mdir "$run/test/obj" -o tb_miss \
      rtl/lib/yl2_fifo.v rtl/lib/yl2_rr_arb.v rtl/lib/yl2_credit.v \
      rtl/bank/yl2_mshr_ctl.v rtl/bank/yl2_mshr_line.v rtl/bank/yl2_mshr_cam.v \
      rtl/bank/yl2_mshr_gnt.v rtl/bank/yl2_mshr.v \
      "$run/test/yl2_snoop.v" "${models[@]}" \
      dv/sva/yl2_mshr_sva.sv dv/sva/yl2_fifo_sva.sv dv/sva/yl2_rr_arb_sva.sv dv/sva/yl2_credit_sva.sv \
      dv/unit/miss/tb_miss.sv >"$run/test/build.log" 2>&1 ||
      { tail -20 "$run/test/build.log"; echo "FAIL netlist test build"; exit 1; }
    failed=0
    for name in mix snoop_heavy credit_wait fill_storm one_set maintenance; do
      for seed in 1 2 3; do
        log=$run/test/$name.$seed.log
        timeout 1800 "$run/test/obj/tb_miss" +test=$name +seed=$seed +verilator+seed+$seed \
          +verilator+rand+reset+2 >"$log" 2>&1
        if [ $? -eq 0 ] && grep -q "^PASS $name seed=$seed" "$log" &&
          ! grep -q '^FAIL\|%Error\|Assertion failed' "$log"; then
          echo "PASS netlist $name seed $seed"
        else
          echo "FAIL netlist $name seed $seed (see $log)"
          failed=1
        fi
      done
    done
    exit $failed
    ;;
  reset)
    mkdir -p "$run/reset"
    iverilog -g2012 -o "$run/reset/sim" -I rtl/include -s snoop_reset_tb -P snoop_reset_tb.SETS=$sets \
      syn/pnr/snoop_reset_tb.v "$netlist" "${models[@]}" >"$run/reset/build.log" 2>&1 ||
      { tail -20 "$run/reset/build.log"; echo "FAIL netlist reset build"; exit 1; }
    vvp -n "$run/reset/sim" >"$run/reset/sim.log" 2>&1
    cat "$run/reset/sim.log" | grep -E "^(PASS|FAIL)"
    grep -q "^PASS" "$run/reset/sim.log" && ! grep -q "^FAIL" "$run/reset/sim.log"
    ;;
  *)
    echo "usage: netlist.sh test|reset [run folder]"
    exit 1
    ;;
esac
