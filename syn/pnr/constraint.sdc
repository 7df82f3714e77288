set clk_period 2353

# The combinational yl2_repl has no clock port, so its paths are timed
# against a virtual clock of the same period.
if {[llength [get_ports -quiet clk]]} {
  create_clock -name clk -period $clk_period [get_ports clk]
} else {
  create_clock -name clk -period $clk_period
}

# The neighbouring units that launch the inputs and capture the outputs sit
# at the end of their own clock trees, so the port delays are referred to a
# virtual clock delayed by a clock tree insertion delay. Without it, every
# input path is 300 ps to 480 ps short of hold once the unit's own tree is
# built, and the hold buffers of the macro data inputs of yl2_dir and yl2_mem
# cannot all be placed. 300 ps is just below the smallest insertion delay
# measured after clock tree synthesis of those two units. The ideal latency of
# clk keeps internal paths unchanged before clock tree synthesis and is
# replaced by the propagated latency after it.
set tree_latency 300
create_clock -name clk_io -period $clk_period
set_clock_latency $tree_latency [get_clocks {clk clk_io}]

# Wire delays are not known before routing, so setup takes 10% of the
# period as uncertainty. Hold takes 20 ps for clock skew.
set_clock_uncertainty -setup [expr {$clk_period * 0.10}] [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

# Unit boundary budget. Every input is launched and every output captured
# by a flop in a neighbouring unit of the bank, with at most 30% of the
# period outside the unit on either side and at least 5% for hold.
set io_max [expr {$clk_period * 0.30}]
set io_min [expr {$clk_period * 0.05}]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -clock clk_io -max $io_max $inputs
set_input_delay -clock clk_io -min $io_min $inputs
set_output_delay -clock clk_io -max $io_max $outputs
set_output_delay -clock clk_io -min $io_min $outputs

# port drive and load (fF), a small buffer in and a few gate inputs out
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs
