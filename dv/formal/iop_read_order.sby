[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top yl2_iop_read_order_formal yl2_iop_read_order_formal.sv -f rtl/yl2.f
prep -top yl2_iop_read_order_formal
cutpoint w:u_rd.rob_rdata
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
yl2_iop_read_order_formal.sv
rtl ../../rtl
