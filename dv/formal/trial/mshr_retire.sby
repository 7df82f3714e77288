[tasks]
bound
limits
bmc

[options]
bound: mode prove
bound: depth 1
limits: mode prove
limits: depth 1
bmc: mode bmc
bmc: depth 40
timeout 900

[engines]
bound: smtbmc bitwuzla
limits: smtbmc bitwuzla
bmc: abc bmc3

[script]
bound: read_slang -D CHECK_BOUND --top yl2_mshr_retire_formal yl2_mshr_retire_formal.sv yl2_rr_limit_formal.sv -f rtl/yl2.f
limits: read_slang -D CHECK_LIMITS --top yl2_mshr_retire_formal yl2_mshr_retire_formal.sv yl2_rr_limit_formal.sv -f rtl/yl2.f
bmc: read_slang -D CHECK_BOUND --top yl2_mshr_retire_formal yl2_mshr_retire_formal.sv yl2_rr_limit_formal.sv -f rtl/yl2.f
prep -top yl2_mshr_retire_formal
memory_map
opt -full
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq

[files]
../yl2_mshr_retire_formal.sv
../yl2_rr_limit_formal.sv
../yl2_mshr_formal_inst.svh
rtl ../../../rtl
