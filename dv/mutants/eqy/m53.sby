[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I gold/rtl/include --top yl2_iop_rd_m53_miter m53_miter.sv gold/rtl/iop/yl2_iop_rd.v gate/rtl/iop/yl2_iop_rd.v gold/rtl/iop/yl2_iop_table.v gold/rtl/iop/yl2_iop_check.v gold/rtl/iop/yl2_iop_beat.v gold/rtl/lib/yl2_fifo.v gold/rtl/lib/yl2_ram_1r1w.v
prep -top yl2_iop_rd_m53_miter
memory_map
opt -full
techmap
opt -fast

[files]
m53_miter.sv
gold
gate
