+incdir+rtl/include
-f rtl/lib.f
rtl/bank/yl2_dir.v
rtl/bank/yl2_repl.v
rtl/bank/yl2_tagpipe_slot.v
rtl/bank/yl2_tagpipe_age.v
rtl/bank/yl2_tagpipe_pay.v
rtl/bank/yl2_tagpipe_inq.v
rtl/bank/yl2_tagpipe_dec.v
rtl/bank/yl2_tagpipe_svc.v
rtl/bank/yl2_tagpipe_stage.v
rtl/bank/yl2_tagpipe.v
rtl/bank/yl2_mshr_ctl.v
rtl/bank/yl2_mshr_line.v
rtl/bank/yl2_mshr_cam.v
rtl/bank/yl2_mshr_gnt.v
rtl/bank/yl2_mshr.v
rtl/bank/yl2_snoop.v
rtl/bank/yl2_data_sub.v
rtl/bank/yl2_data_alu.v
rtl/bank/yl2_data_lbuf.v
rtl/bank/yl2_data_ctl.v
rtl/bank/yl2_data.v
rtl/bank/yl2_mem.v
rtl/bank/yl2_bank.v
rtl/fabric/yl2_xbar_lane.v
rtl/fabric/yl2_xbar.v
rtl/fabric/yl2_cport_rec.v
rtl/fabric/yl2_cport.v
rtl/fabric/yl2_pref.v
rtl/fabric/yl2_iop_decerr.v
rtl/iop/yl2_iop_beat.v
rtl/iop/yl2_iop_check.v
rtl/iop/yl2_iop_table.v
rtl/iop/yl2_iop_rd.v
rtl/iop/yl2_iop_wr.v
rtl/iop/yl2_iop_issue.v
rtl/iop/yl2_iop_gnt.v
rtl/iop/yl2_iop.v
rtl/csr/yl2_csr_count.v
rtl/csr/yl2_csr_errlog.v
rtl/csr/yl2_csr.v
rtl/yl2_top.v
