# usage: openroad -no_init -exit buffer.tcl, with YL2_NETLIST, YL2_SDC,
# YL2_LIBS, YL2_LEFS, YL2_DONT_USE and YL2_BUFFERED set
foreach lef $::env(YL2_LEFS) {
  read_lef $lef
}
foreach lib $::env(YL2_LIBS) {
  read_liberty $lib
}
read_verilog $::env(YL2_NETLIST)
link_design yl2_top
read_sdc $::env(YL2_SDC)
set_dont_use $::env(YL2_DONT_USE)

# Nothing is placed, so every wire is taken as zero length and only pin
# loads count. The fanout limit stands in for the wire load that a placed
# net of that size would add.
set_max_fanout 16 [current_design]

# abc buffers are dropped first, as the flow does at floorplan
remove_buffers
repair_design -pre_placement -verbose

puts "== after buffering"
report_check_types -max_slew -max_capacitance -max_fanout
report_design_area

write_verilog $::env(YL2_BUFFERED)
