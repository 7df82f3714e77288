# Runs at the end of the flow's final report step, on the routed design with
# its extracted parasitics, and writes the figures that report.py checks.
set out [open $::env(REPORTS_DIR)/6_yl2_signoff.rpt w]
set block [ord::get_db_block]

# cells and area
set cells 0
set hold_buffers 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  # buffers added by hold repair, which the resizer names holdN
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
set area [expr {$area / double($dbu * $dbu)}]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $out [format "cells %d" $cells]
puts $out [format "macros %d" $macros]
puts $out [format "area %.1f" $area]
puts $out [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# Every signal net with two or more pins must carry a wire.
set needed 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr needed
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $out [format "nets %d routed %d" $needed $routed]

# worst slack per corner
foreach corner $::env(CORNERS) {
  foreach check {max min} name {setup hold} {
    set slack [sta::format_time [sta::worst_slack_scene [sta::find_scene $corner] $check] 1]
    puts $out [format "corner %s %s %s" $corner $name $slack]
  }
}

# Clock insertion delay of the unit's own tree, over the register clock
# pins at the rising edge, because every register of the design is clocked
# on it.
set registers [llength [all_registers -cells]]
puts $out [format "registers %d" $registers]
puts $out [format "hold_buffers %d" $hold_buffers]
if {$registers > 0} {
  foreach corner $::env(CORNERS) {
    sta::redirect_string_begin
    report_clock_latency -clocks [get_clocks clk] -scenes $corner -digits 1
    set text [sta::redirect_string_end]
    set edge {}
    foreach line [split $text "\n"] {
      if {[regexp {^(rise|fall) -> (rise|fall)$} $line -> from to]} {
        set edge $from$to
      } elseif {$edge eq "riserise" && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $line -> low high]} {
        puts $out [format "latency %s min %.1f max %.1f" $corner $low $high]
      }
    }
  }
}

# failing endpoints, worst first
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    foreach path [find_timing_paths -path_delay $check -scenes $corner \
        -group_path_count 20 -endpoint_path_count 1 -slack_max 0 -sort_by_slack] {
      puts $out [format "failing %s %s slack %s from %s to %s" $corner \
        [expr {$check eq "max" ? "setup" : "hold"}] \
        [format %.1f [get_property $path slack]] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}
puts $out "end"
close $out
