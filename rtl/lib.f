rtl/lib/yl2_fifo.v
rtl/lib/yl2_rr_arb.v
rtl/lib/yl2_credit.v
rtl/lib/yl2_rst_sync.v
rtl/lib/yl2_secded_enc.v
rtl/lib/yl2_secded_dec.v
rtl/lib/yl2_secded_poison.v
rtl/lib/yl2_ram_sp.v
rtl/lib/yl2_ram_1r1w.v
