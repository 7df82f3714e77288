+incdir+rtl/include
-f rtl/lib.f
rtl/bank/yl2_dir.v
rtl/bank/yl2_repl.v
rtl/bank/yl2_tagpipe_inq.v
rtl/bank/yl2_tagpipe_dec.v
rtl/bank/yl2_tagpipe.v
rtl/bank/yl2_mshr.v
rtl/bank/yl2_snoop.v
rtl/bank/yl2_data_sub.v
rtl/bank/yl2_data_alu.v
rtl/bank/yl2_data.v
rtl/bank/yl2_mem.v
rtl/bank/yl2_bank.v
rtl/fabric/yl2_xbar_lane.v
rtl/fabric/yl2_xbar.v
rtl/fabric/yl2_cport_rec.v
rtl/fabric/yl2_cport.v
rtl/fabric/yl2_iop_decerr.v
rtl/yl2_top.v
