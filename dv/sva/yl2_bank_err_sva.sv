module yl2_bank_err_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        tp_log,
    input logic [ 3:0] tp_err_kind,
    input logic [47:0] tp_err_addr,
    input logic        dt_log,
    input logic [47:0] dt_err_addr,
    input logic [ 6:0] dt_err_syndrome,
    input logic        mm_err_valid,
    input logic [ 3:0] mm_err_kind,
    input logic [47:0] mm_err_addr,
    input logic        dt_hold_valid_q,
    input logic [47:0] dt_hold_addr_q,
    input logic [ 7:0] dt_hold_syndrome_q,
    input logic        mm_hold_valid_q,
    input logic [ 3:0] mm_hold_kind_q,
    input logic [47:0] mm_hold_addr_q,
    input logic        bk_err_valid,
    input logic        bk_err_lost,
    input logic [47:0] bk_err_lost_addr,
    input logic [ 3:0] bk_err_kind,
    input logic [47:0] bk_err_addr,
    input logic [ 2:0] dt_evt_corr,
    input logic [ 2:0] dt_evt_uncorr,
    input logic [44:0] bk_event
);

  localparam logic [3:0] KIND_DATA = 4'd1;
  localparam logic [3:0] KIND_FATAL = 4'd3;
  localparam int INC_W = 3;
  localparam int EVENT_DATA_CORR = 13;
  localparam int EVENT_DATA_UNCORR = 14;

  `include "dv/sva/yl2_sva_clocking.svh"

  wire data_dropped = dt_log && dt_hold_valid_q && tp_log;
  wire memory_dropped = mm_err_valid && mm_hold_valid_q && (tp_log || dt_hold_valid_q);

  // every logged error is held or reported lost
  data_error_held_or_lost :
  assert property (dt_log |=> (dt_hold_valid_q && dt_hold_addr_q == $past(dt_err_addr) &&
                               dt_hold_syndrome_q == {1'b0, $past(dt_err_syndrome)}) ||
                   bk_err_lost);
  memory_error_held_or_lost :
  assert property (mm_err_valid |=> (mm_hold_valid_q && mm_hold_kind_q == $past(mm_err_kind) &&
                                     mm_hold_addr_q == $past(mm_err_addr)) || bk_err_lost);
  lost_only_when_full :
  assert property (bk_err_lost |-> $past(data_dropped || memory_dropped));
  lost_reported_at_once :
  assert property (data_dropped || memory_dropped |=> bk_err_lost);
  lost_data_address :
  assert property (data_dropped |=> bk_err_lost_addr == $past(dt_err_addr));
  lost_memory_address :
  assert property (memory_dropped && !data_dropped |=> bk_err_lost_addr == $past(mm_err_addr));

  // a loss travels beside an older error, so the log always has one to overflow
  lost_beside_event :
  assert property (bk_err_lost |-> bk_err_valid);

  // send order: fatal, data hold, memory hold
  fatal_sent_at_once :
  assert property (tp_log |=> bk_err_valid && bk_err_kind == $past(tp_err_kind) &&
                   bk_err_addr == $past(tp_err_addr));
  data_hold_sent :
  assert property (!tp_log && dt_hold_valid_q |=> bk_err_valid && bk_err_kind == KIND_DATA &&
                   bk_err_addr == $past(dt_hold_addr_q));
  data_hold_kept :
  assert property (tp_log && dt_hold_valid_q |=> dt_hold_valid_q && $stable(dt_hold_addr_q));
  memory_hold_sent :
  assert property (!tp_log && !dt_hold_valid_q && mm_hold_valid_q |=> bk_err_valid &&
                   bk_err_kind == $past(mm_hold_kind_q) && bk_err_addr == $past(mm_hold_addr_q));
  memory_hold_kept :
  assert property ((tp_log || dt_hold_valid_q) && mm_hold_valid_q |=> mm_hold_valid_q &&
                   $stable(mm_hold_kind_q) && $stable(mm_hold_addr_q));
  event_has_source :
  assert property (bk_err_valid |-> $past(tp_log || dt_hold_valid_q || mm_hold_valid_q));
  fatal_kind_only_from_tagpipe :
  assert property (bk_err_valid && bk_err_kind == KIND_FATAL |-> $past(tp_log));

  // data error counts pass to the counters unchanged
  data_corrected_counted :
  assert property (1'b1 |=> bk_event[EVENT_DATA_CORR*INC_W+:INC_W] == $past(dt_evt_corr));
  data_uncorrectable_counted :
  assert property (1'b1 |=> bk_event[EVENT_DATA_UNCORR*INC_W+:INC_W] == $past(dt_evt_uncorr));

endmodule

bind yl2_bank yl2_bank_err_sva u_bank_err_sva (.*);
