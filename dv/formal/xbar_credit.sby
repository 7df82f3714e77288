[tasks]
request_core0 request
request_core1 request
request_core2 request
request_core3 request
request_core4 request
request_core5 request
request_core6 request
request_core7 request
request_io request
response_core0 response
response_core1 response
response_core2 response
response_core3 response
response_core4 response
response_core5 response
response_core6 response
response_core7 response

[options]
mode prove
request: depth 8
response: depth 3
timeout 600

[engines]
request: abc pdr
response: smtbmc yices

[script]
request_core0: read_slang -D REQUEST_SIDE -D SOURCE=0 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
request_core1: read_slang -D REQUEST_SIDE -D SOURCE=1 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
request_core2: read_slang -D REQUEST_SIDE -D SOURCE=2 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
request_core3: read_slang -D REQUEST_SIDE -D SOURCE=3 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
request_core4: read_slang -D REQUEST_SIDE -D SOURCE=4 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
request_core5: read_slang -D REQUEST_SIDE -D SOURCE=5 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
request_core6: read_slang -D REQUEST_SIDE -D SOURCE=6 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
request_core7: read_slang -D REQUEST_SIDE -D SOURCE=7 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
request_io: read_slang -D REQUEST_SIDE -D SOURCE=8 -D IO_PORT --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
response_core0: read_slang -D RESPONSE_SIDE -D SOURCE=0 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
response_core1: read_slang -D RESPONSE_SIDE -D SOURCE=1 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
response_core2: read_slang -D RESPONSE_SIDE -D SOURCE=2 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
response_core3: read_slang -D RESPONSE_SIDE -D SOURCE=3 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
response_core4: read_slang -D RESPONSE_SIDE -D SOURCE=4 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
response_core5: read_slang -D RESPONSE_SIDE -D SOURCE=5 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
response_core6: read_slang -D RESPONSE_SIDE -D SOURCE=6 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
response_core7: read_slang -D RESPONSE_SIDE -D SOURCE=7 --top yl2_xbar_credit_formal yl2_xbar_credit_formal.sv yl2_xbar.v yl2_xbar_lane.v yl2_cport.v yl2_cport_rec.v yl2_iop_issue.v yl2_credit.v yl2_fifo.v yl2_rr_arb.v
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
../../rtl/iop/yl2_iop_issue.v
../../rtl/lib/yl2_credit.v
../../rtl/lib/yl2_fifo.v
../../rtl/lib/yl2_rr_arb.v
