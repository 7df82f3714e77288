[options]
mode bmc
depth 12
timeout 600

[engines]
abc bmc3

[script]
read_slang --top yl2_iop_read_order_formal yl2_iop_read_order_formal.sv yl2_iop_rd.v yl2_iop_table.v yl2_iop_check.v yl2_iop_beat.v yl2_fifo.v yl2_ram_1r1w.v
prep -top yl2_iop_read_order_formal
cutpoint w:u_rd.rob_rdata
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
yl2_iop_read_order_formal.sv
../../rtl/include/yl2_defs.vh
../../rtl/include/yl2_iop_func.vh
../../rtl/iop/yl2_iop_rd.v
../../rtl/iop/yl2_iop_table.v
../../rtl/iop/yl2_iop_check.v
../../rtl/iop/yl2_iop_beat.v
../../rtl/lib/yl2_fifo.v
../../rtl/lib/yl2_ram_1r1w.v
