# usage: sta -no_init -exit sta.tcl, with YL2_NETLIST, YL2_TOP, YL2_SDC and
# YL2_LIBS set
foreach lib $::env(YL2_LIBS) {
  read_liberty $lib
}
read_verilog $::env(YL2_NETLIST)
link_design $::env(YL2_TOP)
read_sdc $::env(YL2_SDC)

# The reset tree is built at clock tree synthesis, so before placement only
# data pins are timed and recovery and removal are left out.
set sta_recovery_removal_checks_enabled 0

# path groups
set macros [get_cells -hierarchical -filter "ref_name =~ fake*"]
set registers {}
foreach cell [all_registers -edge_triggered] {
  if {![string match fake* [get_property $cell ref_name]]} {
    lappend registers $cell
  }
}
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
group_path -name reg2reg -from $registers -to $registers
group_path -name reg2ram -from $registers -to $macros
group_path -name ram2reg -from $macros -to $registers
group_path -name ram2ram -from $macros -to $macros
group_path -name in2reg -from $inputs -to $registers
group_path -name in2ram -from $inputs -to $macros
group_path -name reg2out -from $registers -to $outputs
group_path -name ram2out -from $macros -to $outputs
group_path -name in2out -from $inputs -to $outputs
set groups {reg2reg reg2ram ram2reg ram2ram in2reg in2ram reg2out ram2out in2out}

# The unit of a pin is its instance path without the cell name. Yosys joins
# the levels it flattened with dots and OpenSTA the kept ones with slashes.
proc unit_of {cell} {
  set name [string map {\\ ""} [get_full_name $cell]]
  set levels [split $name "/."]
  set units {}
  foreach level [lrange $levels 0 end-1] {
    if {[string match u_* $level] || [string match gen_* $level]} {
      lappend units $level
    }
  }
  if {[llength $units] == 0} {
    return $::env(YL2_TOP)
  }
  return [join $units .]
}

proc units_of {path} {
  set chain {}
  foreach point [get_property $path points] {
    # a port pin of an input path has no cell and is skipped
    if {[catch {get_cells -quiet -of_objects [get_property $point pin]} cell]
        || [llength $cell] == 0 || [get_property $cell is_hierarchical]} {
      continue
    }
    set unit [unit_of $cell]
    if {[lindex $chain end] ne $unit} {
      lappend chain $unit
    }
  }
  return [join $chain " > "]
}

# a path whose points cannot be walked keeps its line, with the error in place of the units
proc path_line {prefix path} {
  if {[catch {units_of $path} units]} {
    set units "(units not listed: $units)"
  }
  format "%s slack %.1f from %s to %s through %s" $prefix \
    [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]] $units
}

# cells and area
set cell_count 0
set macro_count 0
set area 0.0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set lib_cell [get_lib_cells -of_objects $cell]
  incr cell_count
  if {[string match fake* [get_name $lib_cell]]} {
    incr macro_count
  }
  set area [expr {$area + [get_property $lib_cell area]}]
}
puts "== cells and area"
puts [format "cells %d" $cell_count]
puts [format "macros %d" $macro_count]
puts [format "area %.1f" $area]

# slack per path group
puts "== slack per path group (ps)"
foreach group $groups {
  set worst [find_timing_paths -path_delay max -path_group $group \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $worst] == 0} {
    puts [format "group %-8s wns none tns none failing 0" $group]
    continue
  }
  set wns [get_property [lindex $worst 0] slack]
  set tns 0.0
  set failing 0
  if {$wns < 0} {
    foreach path [find_timing_paths -path_delay max -path_group $group \
        -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
      set tns [expr {$tns + [get_property $path slack]}]
      incr failing
    }
  }
  puts [format "group %-8s wns %10.1f tns %14.1f failing %d" $group $wns $tns $failing]
}
puts [format "design wns %.1f tns %.1f" [worst_slack -max] [total_negative_slack -max]]

# worst endpoints over all groups and in each group
set path_count [expr {[info exists ::env(YL2_PATHS)] ? $::env(YL2_PATHS) : 20}]
puts "== worst paths"
set paths [find_timing_paths -path_delay max -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack]
set ranked [lsort -real -index 0 [lmap path $paths {
  list [get_property $path slack] $path
}]]
set rank 0
foreach entry [lrange $ranked 0 [expr {$path_count - 1}]] {
  incr rank
  puts [path_line "path $rank" [lindex $entry 1]]
}

puts "== worst paths per path group"
foreach group $groups {
  set rank 0
  foreach path [find_timing_paths -path_delay max -path_group $group \
      -group_path_count 5 -endpoint_path_count 1] {
    incr rank
    puts [path_line "$group $rank" $path]
  }
}

puts "== worst path per path group in full"
report_checks -path_delay max -group_path_count 1 -endpoint_path_count 1 \
  -format full -fields {fanout}

puts "== worst hold endpoints"
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 -format end
