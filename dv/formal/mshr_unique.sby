[options]
mode bmc
depth 10
timeout 600

[engines]
smtbmc boolector

[script]
read_slang --top yl2_mshr_unique_formal yl2_mshr_unique_formal.sv yl2_mshr.v yl2_rr_arb.v
prep -top yl2_mshr_unique_formal
memory_map
opt -full

[files]
yl2_mshr_unique_formal.sv
../../rtl/include/yl2_defs.vh
../../rtl/bank/yl2_mshr.v
../../rtl/lib/yl2_rr_arb.v
