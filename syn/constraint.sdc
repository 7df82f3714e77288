set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]

# Setup takes the 10% of the period that the layout constraints allow for
# wire delay, so the synthesis slack is read against the same clock.
set_clock_uncertainty -setup [expr {$clk_period * 0.10}] [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Every port is assumed to be launched or captured by a register next to
# the block, with 30% of the period outside at most and 5% at least.
set io_max [expr {$clk_period * 0.30}]
set io_min [expr {$clk_period * 0.05}]
set inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $io_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# port drive and load (fF), a small buffer in and a few gate inputs out
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
