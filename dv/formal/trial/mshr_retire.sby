[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 40
prove: mode prove
prove: depth 4
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --top yl2_mshr_retire_formal yl2_mshr_retire_formal.sv -f rtl/yl2.f
prep -top yl2_mshr_retire_formal
memory_map
opt -full

[files]
yl2_mshr_retire_formal.sv
rtl ../../../rtl
