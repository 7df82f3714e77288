[tasks]
request
response

[options]
mode prove
request: depth 8
response: depth 3
timeout 600

[engines]
request: abc pdr
response: smtbmc yices

[script]
request: read_slang -D REQUEST_SIDE --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
response: read_slang -D RESPONSE_SIDE --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
prep -top yl2_xbar_credit_formal
memory_map
opt -full

[files]
yl2_xbar_credit_formal.sv
../../rtl/include/yl2_defs.vh
../../rtl/fabric/yl2_xbar.v
../../rtl/fabric/yl2_xbar_lane.v
../../rtl/fabric/yl2_cport.v
../../rtl/fabric/yl2_cport_rec.v
../../rtl/lib/yl2_credit.v
../../rtl/lib/yl2_fifo.v
../../rtl/lib/yl2_rr_arb.v
