# FSM extraction is turned off by marking every wire as already encoded.
# fsm_extract ran for more than two hours on yl2_mshr, and a recoded state
# machine is not needed for a timing estimate.
setattr -set fsm_encoding {"none"} w:*

# A module left out as a black box (the banks, synthesized in a run of their
# own) gets a nominal size, because keep_hierarchy needs one for every cell.
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach box $::env(SYNTH_BLACKBOXES) {
    setattr -mod -set gate_cost_equivalent 1 =$box
  }
}
