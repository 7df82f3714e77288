[options]
mode cover
depth 16
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D CHECK_LIVE -D CHECK_FACTS -D CHECK_COVER --top yl2_mshr_retire_formal yl2_mshr_retire_formal.sv yl2_rr_limit_formal.sv yl2_live_wait_formal.sv -f rtl/yl2.f
prep -top yl2_mshr_retire_formal
memory_map
opt -full

[files]
../yl2_mshr_retire_formal.sv
../yl2_rr_limit_formal.sv
../yl2_live_wait_formal.sv
../yl2_mshr_live_formal.svh
../yl2_mshr_formal_inst.svh
rtl ../../../rtl
