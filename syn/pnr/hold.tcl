# Hold repair may add buffers up to HOLD_BUFFER_PERCENT of the instances
# instead of the resizer's 20%. Units whose outputs leave registers directly
# need a few hold buffers on every output bit under the fast-corner minimum
# output delay, more than 20% in yl2_snoop and yl2_mshr_ctl.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  flow_repair_timing_helper -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) {*}$args
}
