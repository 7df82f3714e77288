[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --top yl2_iop_order_formal yl2_iop_order_formal.sv yl2_iop_wr.v yl2_iop_table.v yl2_iop_check.v yl2_iop_beat.v yl2_fifo.v
prep -top yl2_iop_order_formal
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
yl2_iop_order_formal.sv
../../rtl/include/yl2_defs.vh
../../rtl/include/yl2_iop_func.vh
../../rtl/iop/yl2_iop_wr.v
../../rtl/iop/yl2_iop_table.v
../../rtl/iop/yl2_iop_check.v
../../rtl/iop/yl2_iop_beat.v
../../rtl/lib/yl2_fifo.v
