module yl2_data_ctl #(
    parameter SETS   = 512,
    parameter AMO_EN = 1
) (
    clk,
    rst_n,
    tp_dreq_valid_t4,
    tp_dreq_op_t4,
    tp_dreq_line_t4,
    tp_dreq_set_t4,
    tp_dreq_way_t4,
    tp_dreq_gnt_hdr_t4,
    dt_hold,
    ms_fill_valid,
    ms_fill_set,
    ms_fill_way,
    ms_fill_beat,
    ms_fill_poison,
    ms_fill_write,
    ms_fill_forward,
    ms_fill_gnt_hdr,
    ms_dreq_valid,
    dt_ms_ready,
    ms_dreq_line,
    ms_dreq_set,
    ms_dreq_way,
    ms_dreq_gnt_hdr,
    sn_sdata_valid,
    sn_sdata_set,
    sn_sdata_way,
    sn_sdata_beat,
    sn_sdata_poison,
    sn_sdata_forward,
    sn_sdata_gnt_hdr,
    dt_sdata_free,
    dt_fill_free,
    dt_wb_valid,
    dt_wb_idx,
    dt_wb_beat,
    dt_wb_poison,
    dt_gntd_valid,
    dt_gntd_hdr,
    dt_gntd_poison,
    dt_gntd_last,
    dt_err_valid,
    dt_err_uncorrectable,
    dt_err_line,
    dt_err_way,
    dt_err_beat,
    dt_err_syndrome,
    dt_evt_corr,
    dt_evt_uncorr,
    sub_push_valid,
    sub_push_op,
    sub_push_line,
    sub_push_loc,
    sub_push_hdr,
    sub_push_dep,
    sub_rq_wptr,
    sub_rq_live,
    sub_rq_loc,
    sub_rq_count,
    sub_rq_pop,
    sub_rq_pop_idx,
    lb_done_now,
    sub_lb_req,
    sub_lb_row,
    sub_lb_poison,
    sub_lb_take,
    sub_rq_urgent,
    sub_lane_req,
    sub_lane_grant,
    sub_head_hdr,
    sub_lane_poison,
    sub_wb_req,
    sub_wb_grant,
    sub_wb_valid,
    sub_wb_idx,
    sub_wb_beat,
    sub_wb_poison,
    sub_err_valid,
    sub_err_uncorrectable,
    sub_err_way_beat,
    sub_err_line,
    sub_err_syndrome,
    sub_err_pop,
    sub_evt_corr,
    sub_evt_uncorr,
    fill_take,
    fill_slot,
    snoop_slot,
    sub_lb_pick,
    lane_load,
    lane_slot,
    lane_array_q,
    lane_sub_q,
    wb_sub
);

  // the shared constants are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SW = $clog2(SETS);
  localparam SET_HI_W = SW - 2;
  localparam LOC_W = SET_HI_W + YL2_WAY_W;
  localparam ROW_W = LOC_W + 1;
  localparam SUBS = YL2_SUBBANKS;
  localparam EVT_W = $clog2(SUBS + 1);
  localparam [2:0] OP_ATOMIC = 3'd3;

  // request queues
  localparam RQ_DEPTH = 12;
  localparam RQ_W = $clog2(RQ_DEPTH);
  localparam COUNT_W = $clog2(RQ_DEPTH + 1);
  localparam HOLD_FREE = 8;
  localparam [COUNT_W-1:0] HOLD_COUNT = RQ_DEPTH - HOLD_FREE;

  // line buffers, fills in the low entries and snoop data in the high ones
  localparam LB_FILL = YL2_FILL_LINES;
  localparam LB_SNOOP = 4;
  localparam LB_LINES = LB_FILL + LB_SNOOP;
  localparam LB_BEATS = LB_LINES * YL2_BEATS;
  localparam LB_W = $clog2(LB_LINES);
  localparam [1:0] FWD_IDLE = 2'd0;
  localparam [1:0] FWD_BEAT1 = 2'd1;
  localparam [1:0] FWD_DONE = 2'd2;

  input clk;
  input rst_n;

  input tp_dreq_valid_t4;
  input [2:0] tp_dreq_op_t4;
  input [YL2_LINE_W-1:0] tp_dreq_line_t4;
  input [SW-1:0] tp_dreq_set_t4;
  input [YL2_WAY_W-1:0] tp_dreq_way_t4;
  input [YL2_GNT_HDR_W-1:0] tp_dreq_gnt_hdr_t4;
  output dt_hold;

  input ms_fill_valid;
  input [SW-1:0] ms_fill_set;
  input [YL2_WAY_W-1:0] ms_fill_way;
  input ms_fill_beat;
  input ms_fill_poison;
  input ms_fill_write;
  input ms_fill_forward;
  input [YL2_GNT_HDR_W-1:0] ms_fill_gnt_hdr;

  input ms_dreq_valid;
  output dt_ms_ready;
  input [YL2_LINE_W-1:0] ms_dreq_line;
  input [SW-1:0] ms_dreq_set;
  input [YL2_WAY_W-1:0] ms_dreq_way;
  input [YL2_GNT_HDR_W-1:0] ms_dreq_gnt_hdr;

  input sn_sdata_valid;
  input [SW-1:0] sn_sdata_set;
  input [YL2_WAY_W-1:0] sn_sdata_way;
  input sn_sdata_beat;
  input sn_sdata_poison;
  input sn_sdata_forward;
  input [YL2_GNT_HDR_W-1:0] sn_sdata_gnt_hdr;
  output reg dt_sdata_free;
  output reg [1:0] dt_fill_free;

  output dt_wb_valid;
  output [YL2_WB_W-1:0] dt_wb_idx;
  output dt_wb_beat;
  output dt_wb_poison;

  output dt_gntd_valid;
  output [YL2_GNT_HDR_W-1:0] dt_gntd_hdr;
  output dt_gntd_poison;
  output dt_gntd_last;

  output reg dt_err_valid;
  output reg dt_err_uncorrectable;
  output reg [YL2_LINE_W-1:0] dt_err_line;
  output reg [YL2_WAY_W-1:0] dt_err_way;
  output reg dt_err_beat;
  output reg [YL2_WORD_CHECK_W-1:0] dt_err_syndrome;
  output reg [EVT_W-1:0] dt_evt_corr;
  output reg [EVT_W-1:0] dt_evt_uncorr;

  // sub-bank interface
  output [SUBS-1:0] sub_push_valid;
  output [SUBS*3-1:0] sub_push_op;
  output [SUBS*YL2_LINE_W-1:0] sub_push_line;
  output [SUBS*LOC_W-1:0] sub_push_loc;
  output [SUBS*YL2_GNT_HDR_W-1:0] sub_push_hdr;
  output [SUBS*LB_BEATS-1:0] sub_push_dep;
  input [SUBS*RQ_W-1:0] sub_rq_wptr;
  input [SUBS*RQ_DEPTH-1:0] sub_rq_live;
  input [SUBS*RQ_DEPTH*LOC_W-1:0] sub_rq_loc;
  input [SUBS*COUNT_W-1:0] sub_rq_count;
  input [SUBS-1:0] sub_rq_pop;
  input [SUBS*RQ_W-1:0] sub_rq_pop_idx;
  output reg [LB_BEATS-1:0] lb_done_now;
  output reg [SUBS-1:0] sub_lb_req;
  output reg [SUBS*ROW_W-1:0] sub_lb_row;
  output reg [SUBS-1:0] sub_lb_poison;
  input [SUBS-1:0] sub_lb_take;
  output reg [SUBS-1:0] sub_rq_urgent;
  input [SUBS-1:0] sub_lane_req;
  output [SUBS-1:0] sub_lane_grant;
  input [SUBS*YL2_GNT_HDR_W-1:0] sub_head_hdr;
  input [SUBS-1:0] sub_lane_poison;
  input [SUBS-1:0] sub_wb_req;
  output [SUBS-1:0] sub_wb_grant;
  input [SUBS-1:0] sub_wb_valid;
  input [SUBS*YL2_WB_W-1:0] sub_wb_idx;
  input [SUBS-1:0] sub_wb_beat;
  input [SUBS-1:0] sub_wb_poison;
  input [SUBS-1:0] sub_err_valid;
  input [SUBS-1:0] sub_err_uncorrectable;
  input [SUBS*(YL2_WAY_W+1)-1:0] sub_err_way_beat;
  input [SUBS*YL2_LINE_W-1:0] sub_err_line;
  input [SUBS*YL2_WORD_CHECK_W-1:0] sub_err_syndrome;
  output [SUBS-1:0] sub_err_pop;
  input [SUBS-1:0] sub_evt_corr;
  input [SUBS-1:0] sub_evt_uncorr;

  // line buffer data slices
  output fill_take;
  output [LB_W:0] fill_slot;
  output [LB_W:0] snoop_slot;
  output [SUBS*LB_BEATS-1:0] sub_lb_pick;
  output lane_load;
  output [LB_W:0] lane_slot;
  output reg lane_array_q;
  output reg [1:0] lane_sub_q;
  output reg [1:0] wb_sub;

  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire fill_overflow;
  wire snoop_overflow;
  wire [1:0] wb_arb_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SUBS-1:0] sub_near_full;

  // line buffer state
  reg [LB_LINES-1:0] lb_valid;
  reg [LB_LINES-1:0] lb_write;
  reg [LB_LINES-1:0] lb_forward;
  reg [SW-1:0] lb_set[0:LB_LINES-1];
  reg [YL2_WAY_W-1:0] lb_way[0:LB_LINES-1];
  reg [YL2_GNT_HDR_W-1:0] lb_hdr[0:LB_LINES-1];
  reg [1:0] lb_fwd[0:LB_LINES-1];
  reg [LB_BEATS-1:0] lb_poison;
  reg [LB_BEATS-1:0] lb_have;
  reg [LB_BEATS-1:0] lb_written;
  reg [RQ_DEPTH-1:0] lb_dep_rq[0:LB_BEATS-1];
  reg [LB_BEATS-1:0] lb_dep_lb[0:LB_BEATS-1];

  // beats waiting to be written, and those written this cycle
  reg [LB_BEATS-1:0] lb_pending;
  reg [LB_BEATS-1:0] lb_ready;
  always @(*) begin : beat_state
    integer s;
    for (s = 0; s < LB_BEATS; s = s + 1) begin
      lb_pending[s] = lb_valid[s/2] && lb_write[s/2] && lb_have[s] && !lb_written[s];
      lb_ready[s] = lb_pending[s] && (lb_dep_rq[s] == {RQ_DEPTH{1'b0}}) &&
          (lb_dep_lb[s] == {LB_BEATS{1'b0}});
    end
  end

  // request inputs
  wire [1:0] tp_sub = tp_dreq_set_t4[1:0];
  wire [1:0] ms_sub = ms_dreq_set[1:0];
  wire tp_push = tp_dreq_valid_t4 && ((AMO_EN != 0) || (tp_dreq_op_t4 != OP_ATOMIC));

  genvar sub;
  generate
    for (sub = 0; sub < SUBS; sub = sub + 1) begin : gen_near_full
      assign sub_near_full[sub] = sub_rq_count[sub*COUNT_W+:COUNT_W] > HOLD_COUNT;
    end
  endgenerate

  assign dt_hold = |sub_near_full;
  assign dt_ms_ready = !sub_near_full[ms_sub] && !(tp_dreq_valid_t4 && (tp_sub == ms_sub));
  wire ms_push = ms_dreq_valid && dt_ms_ready;

  wire [LOC_W-1:0] tp_loc = {tp_dreq_set_t4[SW-1:2], tp_dreq_way_t4};
  wire [LOC_W-1:0] ms_loc = {ms_dreq_set[SW-1:2], ms_dreq_way};

  // a request waits for older line buffer writes to its line
  reg [LB_BEATS-1:0] tp_dep;
  reg [LB_BEATS-1:0] ms_dep;
  always @(*) begin : request_deps
    integer s;
    for (s = 0; s < LB_BEATS; s = s + 1) begin
      tp_dep[s] = lb_pending[s] && !lb_done_now[s] &&
          (lb_set[s/2] == tp_dreq_set_t4) && (lb_way[s/2] == tp_dreq_way_t4);
      ms_dep[s] = lb_pending[s] && !lb_done_now[s] &&
          (lb_set[s/2] == ms_dreq_set) && (lb_way[s/2] == ms_dreq_way);
    end
  end

  generate
    for (sub = 0; sub < SUBS; sub = sub + 1) begin : gen_push
      wire from_tp = tp_push && (tp_sub == sub);
      wire from_ms = ms_push && (ms_sub == sub);
      assign sub_push_valid[sub] = from_tp || from_ms;
      assign sub_push_op[sub*3+:3] = from_tp ? tp_dreq_op_t4 : 3'd0;
      assign sub_push_line[sub*YL2_LINE_W+:YL2_LINE_W] = from_tp ? tp_dreq_line_t4 : ms_dreq_line;
      assign sub_push_loc[sub*LOC_W+:LOC_W] = from_tp ? tp_loc : ms_loc;
      assign sub_push_hdr[sub*YL2_GNT_HDR_W+:YL2_GNT_HDR_W] = from_tp ? tp_dreq_gnt_hdr_t4 :
          ms_dreq_gnt_hdr;
      assign sub_push_dep[sub*LB_BEATS+:LB_BEATS] = from_tp ? tp_dep : ms_dep;
    end
  endgenerate

  // queued requests of one sub-bank that touch a line, including one pushed now
  function automatic [RQ_DEPTH-1:0] queued_match;
    input [1:0] target;
    input [LOC_W-1:0] loc;
    input [SUBS*RQ_DEPTH-1:0] live;
    input [SUBS*RQ_DEPTH*LOC_W-1:0] locs;
    input [SUBS-1:0] push_valid;
    input [SUBS*LOC_W-1:0] push_loc;
    input [SUBS*RQ_W-1:0] wptr;
    integer entry;
    begin
      for (entry = 0; entry < RQ_DEPTH; entry = entry + 1) begin
        queued_match[entry] = live[target*RQ_DEPTH+entry] &&
            (locs[(target*RQ_DEPTH+entry)*LOC_W+:LOC_W] == loc);
        if (push_valid[target] && (push_loc[target*LOC_W+:LOC_W] == loc) &&
            (wptr[target*RQ_W+:RQ_W] == entry[RQ_W-1:0]))
          queued_match[entry] = 1'b1;
      end
    end
  endfunction

  // fill arrival
  assign fill_take = ms_fill_valid && (ms_fill_write || ms_fill_forward);
  wire [  LOC_W-1:0] fill_loc = {ms_fill_set[SW-1:2], ms_fill_way};
  reg  [LB_FILL-1:0] fill_match;
  reg  [LB_FILL-1:0] fill_free;
  always @(*) begin : fill_lookup
    integer e;
    for (e = 0; e < LB_FILL; e = e + 1) begin
      fill_match[e] = lb_valid[e] && !lb_have[e*2+ms_fill_beat] &&
          (lb_write[e] == ms_fill_write) && (lb_forward[e] == ms_fill_forward) &&
          (ms_fill_write ? ((lb_set[e] == ms_fill_set) && (lb_way[e] == ms_fill_way)) :
           (lb_hdr[e] == ms_fill_gnt_hdr));
      fill_free[e] = !lb_valid[e];
    end
  end

  reg [LB_W-1:0] fill_entry;
  always @(*) begin : fill_choice
    integer e;
    fill_entry = {LB_W{1'b0}};
    for (e = LB_FILL - 1; e >= 0; e = e - 1) begin
      if (fill_free[e]) fill_entry = e[LB_W-1:0];
    end
    for (e = LB_FILL - 1; e >= 0; e = e - 1) begin
      if (fill_match[e]) fill_entry = e[LB_W-1:0];
    end
  end

  wire fill_new = !(|fill_match);
  assign fill_overflow = fill_take && fill_new && !(|fill_free);
  assign fill_slot = {fill_entry, ms_fill_beat};

  reg [LB_BEATS-1:0] fill_dep_lb;
  always @(*) begin : fill_deps
    integer s;
    for (s = 0; s < LB_BEATS; s = s + 1) begin
      fill_dep_lb[s] = ms_fill_write && lb_pending[s] && !lb_done_now[s] &&
          (lb_set[s/2] == ms_fill_set) && (lb_way[s/2] == ms_fill_way) &&
          (s[0] == ms_fill_beat);
    end
  end
  wire [RQ_DEPTH-1:0] fill_dep_rq = ms_fill_write ? queued_match(
      ms_fill_set[1:0], fill_loc, sub_rq_live, sub_rq_loc, sub_push_valid, sub_push_loc, sub_rq_wptr
  ) : {RQ_DEPTH{1'b0}};

  // snoop data arrival
  wire [LOC_W-1:0] snoop_loc = {sn_sdata_set[SW-1:2], sn_sdata_way};
  reg [LB_SNOOP-1:0] snoop_match;
  reg [LB_SNOOP-1:0] snoop_free;
  always @(*) begin : snoop_lookup
    integer e;
    for (e = 0; e < LB_SNOOP; e = e + 1) begin
      snoop_match[e] = lb_valid[LB_FILL+e] && !lb_have[(LB_FILL+e)*2+sn_sdata_beat] &&
          (lb_set[LB_FILL+e] == sn_sdata_set) && (lb_way[LB_FILL+e] == sn_sdata_way);
      snoop_free[e] = !lb_valid[LB_FILL+e];
    end
  end

  reg [LB_W-1:0] snoop_entry;
  always @(*) begin : snoop_choice
    integer e;
    snoop_entry = LB_FILL[LB_W-1:0];
    for (e = LB_SNOOP - 1; e >= 0; e = e - 1) begin
      if (snoop_free[e]) snoop_entry = LB_FILL[LB_W-1:0] + e[LB_W-1:0];
    end
    for (e = LB_SNOOP - 1; e >= 0; e = e - 1) begin
      if (snoop_match[e]) snoop_entry = LB_FILL[LB_W-1:0] + e[LB_W-1:0];
    end
  end

  wire snoop_new = !(|snoop_match);
  assign snoop_overflow = sn_sdata_valid && snoop_new && !(|snoop_free);
  assign snoop_slot = {snoop_entry, sn_sdata_beat};

  // a fill beat arriving in the same cycle is older than the snoop beat
  reg [LB_BEATS-1:0] snoop_dep_lb;
  always @(*) begin : snoop_deps
    integer s;
    for (s = 0; s < LB_BEATS; s = s + 1) begin
      snoop_dep_lb[s] = lb_pending[s] && !lb_done_now[s] &&
          (lb_set[s/2] == sn_sdata_set) && (lb_way[s/2] == sn_sdata_way) &&
          (s[0] == sn_sdata_beat);
      if (fill_take && ms_fill_write && (s[LB_W:0] == fill_slot) && (ms_fill_set == sn_sdata_set) &&
          (ms_fill_way == sn_sdata_way) && (ms_fill_beat == sn_sdata_beat))
        snoop_dep_lb[s] = 1'b1;
    end
  end
  wire [RQ_DEPTH-1:0] snoop_dep_rq = queued_match(
      sn_sdata_set[1:0],
      snoop_loc,
      sub_rq_live,
      sub_rq_loc,
      sub_push_valid,
      sub_push_loc,
      sub_rq_wptr
  );

  // line buffer writes, fills ahead of snoop data and lowest slot first
  reg [LB_BEATS-1:0] lb_pick[0:SUBS-1];
  always @(*) begin : line_writes
    integer s;
    integer k;
    for (k = 0; k < SUBS; k = k + 1) begin
      lb_pick[k] = {LB_BEATS{1'b0}};
      sub_lb_req[k] = 1'b0;
      sub_lb_row[k*ROW_W+:ROW_W] = {ROW_W{1'b0}};
      sub_lb_poison[k] = 1'b0;
      for (s = LB_BEATS - 1; s >= 0; s = s - 1) begin
        if (lb_ready[s] && (lb_set[s/2][1:0] == k[1:0])) begin
          lb_pick[k] = {LB_BEATS{1'b0}};
          lb_pick[k][s] = 1'b1;
          sub_lb_req[k] = 1'b1;
          sub_lb_row[k*ROW_W+:ROW_W] = {lb_set[s/2][SW-1:2], lb_way[s/2], s[0]};
          sub_lb_poison[k] = lb_poison[s];
        end
      end
    end
    lb_done_now = {LB_BEATS{1'b0}};
    for (k = 0; k < SUBS; k = k + 1) begin
      if (sub_lb_take[k]) lb_done_now = lb_done_now | lb_pick[k];
    end
  end

  genvar pick;
  generate
    for (pick = 0; pick < SUBS; pick = pick + 1) begin : gen_pick
      assign sub_lb_pick[pick*LB_BEATS+:LB_BEATS] = lb_pick[pick];
    end
  endgenerate

  // sub-banks whose line buffer beats wait for a queued request
  always @(*) begin : urgent_queues
    integer s;
    sub_rq_urgent = {SUBS{1'b0}};
    for (s = 0; s < LB_BEATS; s = s + 1) begin
      if (lb_pending[s] && (lb_dep_rq[s] != {RQ_DEPTH{1'b0}}))
        sub_rq_urgent[lb_set[s/2][1:0]] = 1'b1;
    end
  end

  // forwarding on the grant lane
  reg [LB_LINES-1:0] fwd_ready;
  reg [LB_LINES-1:0] line_done;
  always @(*) begin : line_state
    integer e;
    for (e = 0; e < LB_LINES; e = e + 1) begin
      fwd_ready[e] = lb_valid[e] && lb_forward[e] && lb_have[e*2] && lb_have[e*2+1] &&
          (lb_fwd[e] == FWD_IDLE);
      line_done[e] = lb_valid[e] && lb_have[e*2] && lb_have[e*2+1] &&
          (!lb_write[e] || (lb_written[e*2] && lb_written[e*2+1])) &&
          (!lb_forward[e] || (lb_fwd[e] == FWD_DONE));
    end
  end

  reg [LB_W-1:0] fwd_entry;
  always @(*) begin : forward_choice
    integer e;
    fwd_entry = {LB_W{1'b0}};
    for (e = LB_LINES - 1; e >= 0; e = e - 1) begin
      if (fwd_ready[e]) fwd_entry = e[LB_W-1:0];
    end
  end
  wire fwd_any = |fwd_ready;

  // line buffers are returned one fill and one snoop line per cycle, each with its credit
  reg [LB_LINES-1:0] line_free;
  always @(*) begin : line_release
    integer e;
    line_free = {LB_LINES{1'b0}};
    for (e = LB_LINES - 1; e >= LB_FILL; e = e - 1) begin
      if (line_done[e]) begin
        line_free[LB_LINES-1:LB_FILL] = {LB_SNOOP{1'b0}};
        line_free[e] = 1'b1;
      end
    end
    for (e = LB_FILL - 1; e >= 0; e = e - 1) begin
      if (line_done[e]) begin
        line_free[LB_FILL-1:0] = {LB_FILL{1'b0}};
        line_free[e] = 1'b1;
      end
    end
  end
  wire snoop_free_now = |line_free[LB_LINES-1:LB_FILL];

  // a fill that takes no line buffer hands its credit back with its last beat
  wire fill_free_now = |line_free[LB_FILL-1:0];
  wire fill_pass_now = ms_fill_valid && !fill_take && ms_fill_beat;

  // grant lane
  reg lane_valid_q;
  reg lane_last_q;
  reg [LB_W-1:0] lane_entry_q;
  reg [YL2_GNT_HDR_W-1:0] lane_hdr_q;
  reg lane_poison_q;

  wire lane_busy_next = lane_valid_q && !lane_last_q;
  wire lane_open = !lane_busy_next && !fwd_any;
  wire [SUBS-1:0] lane_arb_grant;
  wire lane_arb_valid;
  wire [1:0] lane_arb_idx;
  wire lane_start = lane_open && lane_arb_valid;
  wire lane_fwd_start = !lane_busy_next && fwd_any;
  wire lane_fwd_second = lane_busy_next && !lane_array_q;

  assign sub_lane_grant = lane_arb_grant & {SUBS{lane_open}};
  assign lane_load = lane_fwd_second || lane_fwd_start;
  assign lane_slot = lane_fwd_second ? {lane_entry_q, 1'b1} : {fwd_entry, 1'b0};

  yl2_rr_arb #(
      .N(SUBS)
  ) u_lane_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(sub_lane_req),
      .advance(lane_start),
      .grant(lane_arb_grant),
      .grant_valid(lane_arb_valid),
      .grant_idx(lane_arb_idx)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
      lane_last_q  <= 1'b0;
      lane_array_q <= 1'b0;
      lane_sub_q   <= 2'd0;
      lane_entry_q <= {LB_W{1'b0}};
    end else if (lane_busy_next) begin
      lane_last_q <= 1'b1;
    end else if (fwd_any) begin
      lane_valid_q <= 1'b1;
      lane_last_q  <= 1'b0;
      lane_array_q <= 1'b0;
      lane_entry_q <= fwd_entry;
    end else if (lane_start) begin
      lane_valid_q <= 1'b1;
      lane_last_q  <= 1'b0;
      lane_array_q <= 1'b1;
      lane_sub_q   <= lane_arb_idx;
    end else begin
      lane_valid_q <= 1'b0;
      lane_last_q  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (lane_fwd_second) begin
      lane_poison_q <= lb_poison[{lane_entry_q, 1'b1}];
    end else if (lane_fwd_start) begin
      lane_poison_q <= lb_poison[{fwd_entry, 1'b0}];
      lane_hdr_q    <= lb_hdr[fwd_entry];
    end else if (lane_start) begin
      lane_hdr_q <= sub_head_hdr[lane_arb_idx*YL2_GNT_HDR_W+:YL2_GNT_HDR_W];
    end
  end

  assign dt_gntd_valid = lane_valid_q;
  assign dt_gntd_hdr = lane_hdr_q;
  assign dt_gntd_last = lane_last_q;
  assign dt_gntd_poison = lane_array_q ? sub_lane_poison[lane_sub_q] : lane_poison_q;

  // queued requests retired this cycle, per sub-bank
  reg [RQ_DEPTH-1:0] rq_retired[0:SUBS-1];
  always @(*) begin : retired_requests
    integer k;
    integer j;
    for (k = 0; k < SUBS; k = k + 1) begin
      for (j = 0; j < RQ_DEPTH; j = j + 1) begin
        rq_retired[k][j] = sub_rq_pop[k] && (sub_rq_pop_idx[k*RQ_W+:RQ_W] == j[RQ_W-1:0]);
      end
    end
  end

  // line buffer control
  always @(posedge clk or negedge rst_n) begin : line_control
    integer s;
    integer e;
    if (!rst_n) begin
      lb_valid <= {LB_LINES{1'b0}};
      lb_write <= {LB_LINES{1'b0}};
      lb_forward <= {LB_LINES{1'b0}};
      lb_have <= {LB_BEATS{1'b0}};
      lb_written <= {LB_BEATS{1'b0}};
      lb_poison <= {LB_BEATS{1'b0}};
      for (e = 0; e < LB_LINES; e = e + 1) begin
        lb_set[e] <= {SW{1'b0}};
        lb_way[e] <= {YL2_WAY_W{1'b0}};
        lb_fwd[e] <= FWD_IDLE;
      end
      for (s = 0; s < LB_BEATS; s = s + 1) begin
        lb_dep_rq[s] <= {RQ_DEPTH{1'b0}};
        lb_dep_lb[s] <= {LB_BEATS{1'b0}};
      end
      dt_sdata_free <= 1'b0;
      dt_fill_free  <= 2'd0;
    end else begin
      dt_sdata_free <= snoop_free_now;
      dt_fill_free <= {1'b0, fill_free_now} + {1'b0, fill_pass_now};

      // written beats and retired requests release their dependents
      lb_written <= lb_written | lb_done_now;
      for (s = 0; s < LB_BEATS; s = s + 1) begin
        lb_dep_lb[s] <= lb_dep_lb[s] & ~lb_done_now;
        lb_dep_rq[s] <= lb_dep_rq[s] & ~rq_retired[lb_set[s/2][1:0]];
      end

      // forwarding progress
      if (lane_fwd_start) lb_fwd[fwd_entry] <= FWD_BEAT1;
      if (lane_fwd_second) lb_fwd[lane_entry_q] <= FWD_DONE;

      lb_valid <= lb_valid & ~line_free;

      // arrivals
      if (fill_take) begin
        if (fill_new) begin
          lb_valid[fill_entry] <= 1'b1;
          lb_write[fill_entry] <= ms_fill_write;
          lb_forward[fill_entry] <= ms_fill_forward;
          lb_set[fill_entry] <= ms_fill_set;
          lb_way[fill_entry] <= ms_fill_way;
          lb_fwd[fill_entry] <= FWD_IDLE;
          lb_have[{fill_entry, !ms_fill_beat}] <= 1'b0;
          lb_written[{fill_entry, !ms_fill_beat}] <= 1'b0;
        end
        lb_have[fill_slot] <= 1'b1;
        lb_written[fill_slot] <= 1'b0;
        lb_poison[fill_slot] <= ms_fill_poison;
        lb_dep_rq[fill_slot] <= fill_dep_rq;
        lb_dep_lb[fill_slot] <= fill_dep_lb;
      end
      if (sn_sdata_valid) begin
        if (snoop_new) begin
          lb_valid[snoop_entry] <= 1'b1;
          lb_write[snoop_entry] <= 1'b1;
          lb_forward[snoop_entry] <= sn_sdata_forward;
          lb_set[snoop_entry] <= sn_sdata_set;
          lb_way[snoop_entry] <= sn_sdata_way;
          lb_fwd[snoop_entry] <= FWD_IDLE;
          lb_have[{snoop_entry, !sn_sdata_beat}] <= 1'b0;
          lb_written[{snoop_entry, !sn_sdata_beat}] <= 1'b0;
        end
        lb_have[snoop_slot] <= 1'b1;
        lb_written[snoop_slot] <= 1'b0;
        lb_poison[snoop_slot] <= sn_sdata_poison;
        lb_dep_rq[snoop_slot] <= snoop_dep_rq;
        lb_dep_lb[snoop_slot] <= snoop_dep_lb;
      end
    end
  end

  always @(posedge clk) begin
    if (fill_take && fill_new) lb_hdr[fill_entry] <= ms_fill_gnt_hdr;
    if (sn_sdata_valid && snoop_new) lb_hdr[snoop_entry] <= sn_sdata_gnt_hdr;
  end

  // victim beats to the writeback buffer, one sub-bank at a time
  reg wb_start_q;
  wire [SUBS-1:0] wb_arb_grant;
  wire wb_arb_valid;
  wire wb_start = !wb_start_q && wb_arb_valid;

  assign sub_wb_grant = wb_arb_grant & {SUBS{!wb_start_q}};

  yl2_rr_arb #(
      .N(SUBS)
  ) u_wb_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(sub_wb_req),
      .advance(wb_start),
      .grant(wb_arb_grant),
      .grant_valid(wb_arb_valid),
      .grant_idx(wb_arb_idx)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_start_q <= 1'b0;
    else wb_start_q <= wb_start;
  end

  always @(*) begin : victim_source
    integer k;
    wb_sub = 2'd0;
    for (k = SUBS - 1; k >= 0; k = k - 1) begin
      if (sub_wb_valid[k]) wb_sub = k[1:0];
    end
  end

  assign dt_wb_valid = |sub_wb_valid;
  assign dt_wb_idx = sub_wb_idx[wb_sub*YL2_WB_W+:YL2_WB_W];
  assign dt_wb_beat = sub_wb_beat[wb_sub];
  assign dt_wb_poison = sub_wb_poison[wb_sub];

  // error events, one per cycle
  wire err_arb_valid;
  wire [1:0] err_arb_idx;
  wire [YL2_WAY_W:0] err_way_beat = sub_err_way_beat[err_arb_idx*(YL2_WAY_W+1)+:YL2_WAY_W+1];

  yl2_rr_arb #(
      .N(SUBS)
  ) u_err_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(sub_err_valid),
      .advance(1'b1),
      .grant(sub_err_pop),
      .grant_valid(err_arb_valid),
      .grant_idx(err_arb_idx)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_err_valid <= 1'b0;
      dt_err_uncorrectable <= 1'b0;
      dt_err_line <= {YL2_LINE_W{1'b0}};
      dt_err_way <= {YL2_WAY_W{1'b0}};
      dt_err_beat <= 1'b0;
      dt_err_syndrome <= {YL2_WORD_CHECK_W{1'b0}};
    end else begin
      dt_err_valid <= err_arb_valid;
      if (err_arb_valid) begin
        dt_err_uncorrectable <= sub_err_uncorrectable[err_arb_idx];
        dt_err_line <= sub_err_line[err_arb_idx*YL2_LINE_W+:YL2_LINE_W];
        dt_err_way <= err_way_beat[YL2_WAY_W:1];
        dt_err_beat <= err_way_beat[0];
        dt_err_syndrome <= sub_err_syndrome[err_arb_idx*YL2_WORD_CHECK_W+:YL2_WORD_CHECK_W];
      end
    end
  end

  // error events of the cycle
  reg [EVT_W-1:0] corr_count;
  reg [EVT_W-1:0] uncorr_count;
  always @(*) begin : event_count
    integer k;
    corr_count   = {EVT_W{1'b0}};
    uncorr_count = {EVT_W{1'b0}};
    for (k = 0; k < SUBS; k = k + 1) begin
      corr_count   = corr_count + {{EVT_W - 1{1'b0}}, sub_evt_corr[k]};
      uncorr_count = uncorr_count + {{EVT_W - 1{1'b0}}, sub_evt_uncorr[k]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dt_evt_corr   <= {EVT_W{1'b0}};
      dt_evt_uncorr <= {EVT_W{1'b0}};
    end else begin
      dt_evt_corr   <= corr_count;
      dt_evt_uncorr <= uncorr_count;
    end
  end

endmodule
