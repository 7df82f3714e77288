set clk_period 2353

# The combinational yl2_repl has no clock port, so its paths are timed
# against a virtual clock of the same period.
if {[llength [get_ports -quiet clk]]} {
  create_clock -name clk -period $clk_period [get_ports clk]
} else {
  create_clock -name clk -period $clk_period
}

# The neighbouring units that launch the inputs and capture the outputs sit
# at the end of their own clock trees, so the maximum port delays and the
# minimum input delay are moved by a clock tree insertion delay, later for
# inputs and earlier for outputs. Without it, every input path loses the
# insertion delay of the unit's own tree from its hold slack, and the hold
# buffers on the macro data inputs of yl2_dir and yl2_mem cannot all be
# placed. The shift is written into the port delays because a virtual clock
# with that latency had no effect in the flow's clock tree step, where clocks
# are propagated. Before clock tree synthesis the clock is ideal with no
# latency, so input paths are tighter for setup there than after it.
#
# One SDC serves both corners, because the flow reads a single mode. The
# maximum delays take 300 ps, just below the smallest slow-corner insertion
# delay of yl2_dir and yl2_mem. The minimum input delay takes 50 ps, a little
# below the shortest fast-corner tree measured (yl2_tagpipe_svc, 58 ps), so
# that a unit's own tree supplies part of what its outputs must hold.
set tree_latency 300
set tree_latency_min 50
set hold_uncertainty 20

# Wire delays are not known before routing, so setup takes 10% of the
# period as uncertainty. Hold takes 20 ps for clock skew.
set_clock_uncertainty -setup [expr {$clk_period * 0.10}] [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# Unit boundary budget. Every input is launched and every output captured
# by a flop in a neighbouring unit of the bank, with at most 30% of the
# period outside the unit on either side and at least 5% for hold.
set io_max [expr {$clk_period * 0.30}]
set io_min [expr {$clk_period * 0.05}]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -clock clk -max [expr {$io_max + $tree_latency}] $inputs
set_input_delay -clock clk -min [expr {$io_min + $tree_latency_min}] $inputs
set_output_delay -clock clk -max [expr {$io_max - $tree_latency}] $outputs

# An output must hold its value until the earliest time at which the
# minimum input delay lets an input change, so the hold checks of the two
# units on a boundary meet. The receiving unit checks its own clock tree
# against that time, so no tree figure enters the output side.
set_output_delay -clock clk -min [expr {$hold_uncertainty - $io_min - $tree_latency_min}] $outputs

# port drive and load (fF), a small buffer in and a few gate inputs out
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs
