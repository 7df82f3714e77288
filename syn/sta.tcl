# usage: sta -exit sta.tcl, with YL2_NETLIST, YL2_SDC and YL2_LIBS set
foreach lib $::env(YL2_LIBS) {
  read_liberty $lib
}
read_verilog $::env(YL2_NETLIST)
link_design yl2_top
read_sdc $::env(YL2_SDC)

# The reset tree is built at clock tree synthesis, so before placement only
# data pins are timed and recovery and removal are left out.
set sta_recovery_removal_checks_enabled 0

puts "== worst negative slack"
report_wns
report_tns

puts "== worst path per path group"
report_checks -path_delay max -group_path_count 1 -format full -fields {fanout}

puts "== worst endpoints"
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 -format end

puts "== worst hold endpoints"
report_checks -path_delay min -group_path_count 20 -endpoint_path_count 1 -format end
