[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top yl2_mshr_unique_formal yl2_mshr_unique_formal.sv -f rtl/yl2.f
prep -top yl2_mshr_unique_formal
memory_map
opt -full

[files]
yl2_mshr_unique_formal.sv
yl2_mshr_formal_inst.svh
rtl ../../rtl
