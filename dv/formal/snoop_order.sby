[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top yl2_snoop_order_formal yl2_snoop_order_formal.sv yl2_snoop.v yl2_xbar.v yl2_xbar_lane.v yl2_credit.v yl2_rr_arb.v
prep -top yl2_snoop_order_formal
memory_map
opt -full

[files]
yl2_snoop_order_formal.sv
../../rtl/include/yl2_defs.vh
../../rtl/bank/yl2_snoop.v
../../rtl/fabric/yl2_xbar.v
../../rtl/fabric/yl2_xbar_lane.v
../../rtl/lib/yl2_credit.v
../../rtl/lib/yl2_rr_arb.v
