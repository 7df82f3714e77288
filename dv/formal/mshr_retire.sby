[tasks]
bound
live
limits

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
bound: read_slang -D CHECK_BOUND -D CHECK_FACTS --top yl2_mshr_retire_formal yl2_mshr_retire_formal.sv yl2_rr_limit_formal.sv yl2_live_wait_formal.sv -f rtl/yl2.f
live: read_slang -D CHECK_LIVE -D CHECK_FACTS --top yl2_mshr_retire_formal yl2_mshr_retire_formal.sv yl2_rr_limit_formal.sv yl2_live_wait_formal.sv -f rtl/yl2.f
limits: read_slang -D CHECK_LIMITS --top yl2_mshr_retire_formal yl2_mshr_retire_formal.sv yl2_rr_limit_formal.sv yl2_live_wait_formal.sv -f rtl/yl2.f
prep -top yl2_mshr_retire_formal
memory_map
opt -full

[files]
yl2_mshr_retire_formal.sv
yl2_rr_limit_formal.sv
yl2_live_wait_formal.sv
yl2_mshr_formal_inst.svh
yl2_mshr_live_formal.svh
rtl ../../rtl
