#!/usr/bin/env bash
# Usage: syn/pnr/netlist.sh test|top|reset [run folder]
# Every check uses netlists of the layout flow's synthesis step. The unit check
# (test) takes yl2_snoop at the 32 sets of the miss unit testbench, the
# top-level check (top) the units of NETLIST_UNITS (default yl2_snoop) at the
# 128 sets of make pnr, and the reset check yl2_snoop at 128 sets.
set -u

check=${1:?usage: netlist.sh test|top|reset [run folder]}
case $check in
  test) sets=32 ;;
  top | reset) sets=128 ;;
  *)
    echo "usage: netlist.sh test|top|reset [run folder]"
    exit 1
    ;;
esac
root=$(cd "$(dirname "$0")/../.." && pwd)
run=$(realpath -m "${2:-$root/build/netlist_s$sets}")
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"
units=yl2_snoop
[ "$check" = top ] && units=${NETLIST_UNITS:-yl2_snoop}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/*RVT*.v "$cells/empty.v" "$root"/rtl/macro/*.v)
cd "$root" || exit 1

# a unit with a BANK parameter has one netlist per bank (folder UNIT_bankN)
netlist_of() {
  echo "$run/$1/flow/results/asap7/${1%_bank[0-9]}/base/1_2_yosys.v"
}

# parameters that the design sets on the instance, declared again in the copy
params_of() {
  case $1 in
    yl2_snoop | yl2_tagpipe_svc) echo "SETS=$sets" ;;
    yl2_repl) echo "PART_EN=1" ;;
    *) return 1 ;;
  esac
}

# checkers that read signals inside the unit, left out with its netlist
checkers_of() {
  case $1 in
    yl2_snoop) echo dv/sva/yl2_snoop_sva.sv ;;
    yl2_repl) echo dv/sva/yl2_repl_sva.sv ;;
  esac
}

# set index input, whose width shows the set count a netlist was made at
set_port_of() {
  case $1 in
    yl2_snoop) echo ms_snp_set ;;
    yl2_tagpipe_svc) echo cs_mnt_set ;;
  esac
}

banks_of() {
  [ "$1" = yl2_tagpipe_svc ] && echo 0 1 2 3
}

make_netlist() {
  local unit=$1 bank=${2:-} folder=$1 netlist port bits=0
  [ -n "$bank" ] && folder=${unit}_bank$bank
  netlist=$(netlist_of "$folder")
  params_of "$unit" >/dev/null || { echo "FAIL no netlist check for $unit"; return 1; }
  if [ ! -s "$netlist" ]; then
    PNR_SETS=$sets PNR_BANK=${bank:-0} nice -n 5 bash syn/pnr/run.sh "$unit" synth "$run/$folder" ||
      return 1
    [ -n "$bank" ] && echo "$bank" >"$run/$folder/bank"
  fi
  [ -s "$netlist" ] || { echo "FAIL missing $netlist"; return 1; }
  grep -q "^module $unit(" "$netlist" || { echo "FAIL no $unit in $netlist"; return 1; }
  port=$(set_port_of "$unit")
  if [ -n "$port" ]; then
    while [ $((1 << bits)) -lt "$sets" ]; do bits=$((bits + 1)); done
    grep -q "^  input \[$((bits - 1)):0\] $port;" "$netlist" ||
      { echo "FAIL $netlist was not made at $sets sets"; return 1; }
  fi
  if [ -n "$bank" ] && [ "$(cat "$run/$folder/bank" 2>/dev/null)" != "$bank" ]; then
    echo "FAIL $netlist was not made for bank $bank"
    return 1
  fi
}

# The parameters change nothing in a netlist, so a value other than the one it
# was made with stops the simulation.
param_lines() {
  local param
  for param in $(params_of "$1"); do
    echo "  parameter ${param%=*} = ${param#*=};"
    echo "  initial if (${param%=*} != ${param#*=}) \$fatal(1, \"$1 netlist made with $param\");"
  done
}

# copy of a netlist under another module name, with lines after its port list
copy_netlist() {
  LINES_AFTER=$3 awk -v name="$2" '
    /^module / && !done { sub(/^module [A-Za-z0-9_]+\(/, "module " name "("); header = 1 }
    { print }
    header && /\);/ {
      if (ENVIRON["LINES_AFTER"] != "") print ENVIRON["LINES_AFTER"]
      header = 0
      done = 1
    }
  ' "$1"
}

# A unit with a BANK parameter becomes a module of the same ports that takes
# the netlist of its bank.
bank_wrapper() {
  local unit=$1 netlist bank
  netlist=$(netlist_of "${unit}_bank0")
  sed -n "/^module $unit(/,/);/p" "$netlist"
  param_lines "$unit"
  echo "  parameter BANK = 0;"
  grep -E '^  (input|output) ' "$netlist"
  echo "  generate"
  echo "    case (BANK)"
  for bank in $(banks_of "$unit"); do
    echo "      $bank: begin : g_bank$bank"
    echo "        ${unit}_bank$bank u_netlist (.*);"
    echo "      end"
  done
  echo "      default: begin : g_no_bank"
  echo "        initial \$fatal(1, \"no $unit netlist for bank %0d\", BANK);"
  echo "      end"
  echo "    endcase"
  echo "  endgenerate"
  echo "endmodule"
}

# the netlist files that stand for a unit, written into a folder
place_netlist() {
  local unit=$1 folder=$2 bank
  if [ -z "$(banks_of "$unit")" ]; then
    copy_netlist "$(netlist_of "$unit")" "$unit" "$(param_lines "$unit")" >"$folder/$unit.v"
    echo "$folder/$unit.v"
    return
  fi
  bank_wrapper "$unit" >"$folder/$unit.v"
  echo "$folder/$unit.v"
  for bank in $(banks_of "$unit"); do
    copy_netlist "$(netlist_of "${unit}_bank$bank")" "${unit}_bank$bank" "" \
      >"$folder/${unit}_bank$bank.v"
    echo "$folder/${unit}_bank$bank.v"
  done
}

# source files of a file list, nested lists included
read_list() {
  local line
  while read -r line || [ -n "$line" ]; do
    case $line in
      '' | '#'* | +*) ;;
      -f\ *) read_list "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}

for unit in $units; do
  if [ -n "$(banks_of "$unit")" ]; then
    for bank in $(banks_of "$unit"); do
      make_netlist "$unit" "$bank" || exit 1
    done
    # the bank number must have reached synthesis, seen without the source attributes
    for bank in $(banks_of "$unit"); do
      grep -v '^ *(\*' "$(netlist_of "${unit}_bank$bank")" | md5sum
    done | sort | uniq -d | grep -q . &&
      { echo "FAIL $unit netlists of two banks are the same"; exit 1; }
  else
    make_netlist "$unit" || exit 1
  fi
done

case $check in
  test)
    mkdir -p "$run/test"
    place_netlist yl2_snoop "$run/test" >/dev/null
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
  top)
    # the top-level testbench with the netlists in place of their RTL, through
    # the file lists of dv/tb/run.sh
    top=$run/top
    mkdir -p "$top"
    files=()
    skip=()
    sva=()
    for unit in $units; do
      files+=($(place_netlist "$unit" "$top"))
      skip+=("rtl/bank/$unit.v" $(checkers_of "$unit"))
    done
    # The cell models set a timescale of 1ns/10ps, which would carry over to
    # the testbench files after them, so a file that sets the testbench's own
    # follows them.
    echo '`timescale 1ns / 1ps' >"$top/timescale.v"
    # The parser warns of the cells' specify blocks before it reads a file
    # pattern, so that warning is turned off everywhere.
    printf '`verilator_config\nlint_off -rule SPECIFYIGN\nlint_off -file "%s/*"\nlint_off -file "%s/*"\n' \
      "$cells" "$top" >"$top/netlist.vlt"
    rtl=$(read_list rtl/yl2.f | grep -v -x -F "$(printf '%s\n' "${skip[@]}")")
    for file in dv/sva/*.sv; do
      printf '%s\n' "${skip[@]}" | grep -q -x -F "$file" || sva+=("$file")
    done
    rm -rf "$top/env/logs"
    echo "netlists of $units at $sets sets, checkers left out: $(printf '%s\n' "${skip[@]}" | grep '^dv/' | tr '\n' ' ')"
    TOP_FILES="$top/netlist.vlt $rtl ${files[*]} ${models[*]} $top/timescale.v" \
      SVA_FILES="${sva[*]}" LIST=${NETLIST_LIST:-dv/tests/netlist.txt} \
      bash dv/tb/run.sh "$top/env" | tee "$top/run.log"
    status=${PIPESTATUS[0]}
    # the runner passes a run on its PASS line, and no log may hold an error
    grep -q "^PASS" "$top/run.log" || { echo "FAIL no run passed"; status=1; }
    for log in "$top"/env/logs/*.log; do
      [ -f "$log" ] || continue
      if grep -q '^FAIL\|%Error\|Assertion failed\|%Fatal' "$log"; then
        echo "FAIL error in $log"
        status=1
      fi
    done
    exit "$status"
    ;;
  reset)
    mkdir -p "$run/reset"
    iverilog -g2012 -o "$run/reset/sim" -I rtl/include -s snoop_reset_tb -P snoop_reset_tb.SETS=$sets \
      syn/pnr/snoop_reset_tb.v "$(netlist_of yl2_snoop)" "${models[@]}" >"$run/reset/build.log" 2>&1 ||
      { tail -20 "$run/reset/build.log"; echo "FAIL netlist reset build"; exit 1; }
    vvp -n "$run/reset/sim" >"$run/reset/sim.log" 2>&1
    grep -E "^(PASS|FAIL)" "$run/reset/sim.log"
    grep -q "^PASS" "$run/reset/sim.log" && ! grep -q "^FAIL" "$run/reset/sim.log"
    ;;
esac
