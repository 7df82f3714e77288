[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top yl2_iop_gnt_formal yl2_iop_gnt_formal.sv -f rtl/yl2.f
prep -top yl2_iop_gnt_formal
memory_map
opt -full

[files]
yl2_iop_gnt_formal.sv
rtl ../../rtl
