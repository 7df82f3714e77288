# usage: openroad -no_init -exit buffer.tcl, with YL2_NETLIST, YL2_SDC,
# YL2_TOP, YL2_LIBS, YL2_LEFS, YL2_DONT_USE and YL2_BUFFERED set
foreach lef $::env(YL2_LEFS) {
  read_lef $lef
}
foreach lib $::env(YL2_LIBS) {
  read_liberty $lib
}
read_verilog $::env(YL2_NETLIST)
link_design $::env(YL2_TOP)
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

# The buffered bank is also written as an abstract (a timing model and a
# LEF macro with its pins), which stands in for the four banks while the
# rest of the design is buffered.
if {[info exists ::env(YL2_ABSTRACT)]} {
  set top $::env(YL2_TOP)
  write_timing_model -library_name ${top}_abstract -cell_name $top \
    $::env(YL2_ABSTRACT).lib

  set terms [[ord::get_db_block] getBTerms]
  set pitch 0.048
  set side [expr {([llength $terms] + 1) * $pitch}]
  set lef [open $::env(YL2_ABSTRACT).lef w]
  puts $lef "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;"
  puts $lef "MACRO $top\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;"
  puts $lef [format "  SIZE %.3f BY %.3f ;" $side $side]
  set y 0.0
  foreach term $terms {
    set name [$term getName]
    puts $lef "  PIN $name\n    DIRECTION [$term getIoType] ;"
    puts $lef "    USE [$term getSigType] ;\n    PORT\n      LAYER M4 ;"
    puts $lef [format "        RECT 0 %.3f 0.024 %.3f ;" $y [expr {$y + 0.024}]]
    puts $lef "    END\n  END $name"
    set y [expr {$y + $pitch}]
  }
  puts $lef "END $top\nEND LIBRARY"
  close $lef
}
