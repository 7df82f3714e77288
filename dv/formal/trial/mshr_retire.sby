[tasks]
bmc
bmc3
prove

[options]
bmc: mode bmc
bmc: depth 40
bmc3: mode bmc
bmc3: depth 40
prove: mode prove
prove: depth 4
timeout 900

[engines]
bmc: smtbmc bitwuzla
prove: smtbmc bitwuzla
bmc3: abc bmc3

[script]
read_slang --top yl2_mshr_retire_formal yl2_mshr_retire_formal.sv -f rtl/yl2.f
prep -top yl2_mshr_retire_formal
memory_map
opt -full
bmc3: techmap
bmc3: opt -fast
bmc3: setundef -anyseq

[files]
yl2_mshr_retire_formal.sv
rtl ../../../rtl
