module yl2_data #(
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
    tp_dreq_data_t4,
    tp_dreq_mask_t4,
    tp_dreq_poison_t4,
    tp_dreq_gnt_hdr_t4,
    tp_dreq_wb_idx_t4,
    tp_dreq_amo_op_t4,
    tp_dreq_amo_size_t4,
    tp_dreq_amo_offset_t4,
    dt_hold,
    ms_fill_valid,
    ms_fill_set,
    ms_fill_way,
    ms_fill_beat,
    ms_fill_data,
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
    sn_sdata_data,
    sn_sdata_poison,
    sn_sdata_forward,
    sn_sdata_gnt_hdr,
    dt_sdata_free,
    dt_fill_free,
    dt_wb_valid,
    dt_wb_idx,
    dt_wb_beat,
    dt_wb_data,
    dt_wb_poison,
    dt_gntd_valid,
    dt_gntd_hdr,
    dt_gntd_data,
    dt_gntd_poison,
    dt_gntd_last,
    dt_err_valid,
    dt_err_uncorrectable,
    dt_err_line,
    dt_err_way,
    dt_err_beat,
    dt_err_syndrome,
    dt_evt_corr,
    dt_evt_uncorr
);

  // the shared constants are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SW = $clog2(SETS);
  localparam SET_HI_W = SW - 2;
  localparam LOC_W = SET_HI_W + YL2_WAY_W;
  localparam ROW_W = LOC_W + 1;
  localparam ROWS = SETS / YL2_SUBBANKS * YL2_WAYS * YL2_BEATS;
  localparam CODE_W = YL2_WORDS_PER_BEAT * YL2_WORD_CODE_W;
  localparam SUBS = YL2_SUBBANKS;
  localparam EVT_W = $clog2(SUBS + 1);

  // request queues and line buffers, as in yl2_data_ctl
  localparam RQ_DEPTH = 12;
  localparam RQ_W = $clog2(RQ_DEPTH);
  localparam COUNT_W = $clog2(RQ_DEPTH + 1);
  localparam LB_LINES = YL2_FILL_LINES + 4;
  localparam LB_BEATS = LB_LINES * YL2_BEATS;
  localparam LB_W = $clog2(LB_LINES);

  // line buffer data in slices of 64 bits
  localparam SLICES = 4;
  localparam SLICE_W = YL2_DATA_W / SLICES;

  input clk;
  input rst_n;

  input tp_dreq_valid_t4;
  input [2:0] tp_dreq_op_t4;
  input [YL2_LINE_W-1:0] tp_dreq_line_t4;
  input [SW-1:0] tp_dreq_set_t4;
  input [YL2_WAY_W-1:0] tp_dreq_way_t4;
  input [YL2_LINE_DATA_W-1:0] tp_dreq_data_t4;
  input [YL2_LINE_STRB_W-1:0] tp_dreq_mask_t4;
  input [YL2_BEATS-1:0] tp_dreq_poison_t4;
  input [YL2_GNT_HDR_W-1:0] tp_dreq_gnt_hdr_t4;
  input [YL2_WB_W-1:0] tp_dreq_wb_idx_t4;
  input [YL2_AMO_W-1:0] tp_dreq_amo_op_t4;
  input tp_dreq_amo_size_t4;
  input [YL2_OFFSET_W-1:0] tp_dreq_amo_offset_t4;
  output dt_hold;

  input ms_fill_valid;
  input [SW-1:0] ms_fill_set;
  input [YL2_WAY_W-1:0] ms_fill_way;
  input ms_fill_beat;
  input [YL2_DATA_W-1:0] ms_fill_data;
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
  input [YL2_DATA_W-1:0] sn_sdata_data;
  input sn_sdata_poison;
  input sn_sdata_forward;
  input [YL2_GNT_HDR_W-1:0] sn_sdata_gnt_hdr;
  output dt_sdata_free;
  output [1:0] dt_fill_free;

  output dt_wb_valid;
  output [YL2_WB_W-1:0] dt_wb_idx;
  output dt_wb_beat;
  output [YL2_DATA_W-1:0] dt_wb_data;
  output dt_wb_poison;

  output dt_gntd_valid;
  output [YL2_GNT_HDR_W-1:0] dt_gntd_hdr;
  output [YL2_DATA_W-1:0] dt_gntd_data;
  output dt_gntd_poison;
  output dt_gntd_last;

  output dt_err_valid;
  output dt_err_uncorrectable;
  output [YL2_LINE_W-1:0] dt_err_line;
  output [YL2_WAY_W-1:0] dt_err_way;
  output dt_err_beat;
  output [YL2_WORD_CHECK_W-1:0] dt_err_syndrome;
  output [EVT_W-1:0] dt_evt_corr;
  output [EVT_W-1:0] dt_evt_uncorr;


  // sub-bank interface
  wire [SUBS-1:0] sub_push_valid;
  wire [SUBS*3-1:0] sub_push_op;
  wire [SUBS*YL2_LINE_W-1:0] sub_push_line;
  wire [SUBS*LOC_W-1:0] sub_push_loc;
  wire [SUBS*YL2_GNT_HDR_W-1:0] sub_push_hdr;
  wire [SUBS*LB_BEATS-1:0] sub_push_dep;
  wire [SUBS*RQ_W-1:0] sub_rq_wptr;
  wire [SUBS*RQ_DEPTH-1:0] sub_rq_live;
  wire [SUBS*RQ_DEPTH*LOC_W-1:0] sub_rq_loc;
  wire [SUBS*COUNT_W-1:0] sub_rq_count;
  wire [SUBS-1:0] sub_rq_pop;
  wire [SUBS*RQ_W-1:0] sub_rq_pop_idx;
  wire [LB_BEATS-1:0] lb_done_now;
  wire [SUBS-1:0] sub_lb_req;
  wire [SUBS*ROW_W-1:0] sub_lb_row;
  wire [SUBS*YL2_DATA_W-1:0] sub_lb_data;
  wire [SUBS-1:0] sub_lb_poison;
  wire [SUBS-1:0] sub_lb_take;
  wire [SUBS-1:0] sub_rq_urgent;
  wire [SUBS-1:0] sub_lane_req;
  wire [SUBS-1:0] sub_lane_grant;
  wire [SUBS*YL2_GNT_HDR_W-1:0] sub_head_hdr;
  wire [SUBS*YL2_DATA_W-1:0] sub_lane_data;
  wire [SUBS-1:0] sub_lane_poison;
  wire [SUBS-1:0] sub_wb_req;
  wire [SUBS-1:0] sub_wb_grant;
  wire [SUBS-1:0] sub_wb_valid;
  wire [SUBS*YL2_WB_W-1:0] sub_wb_idx;
  wire [SUBS-1:0] sub_wb_beat;
  wire [SUBS*YL2_DATA_W-1:0] sub_wb_data;
  wire [SUBS-1:0] sub_wb_poison;
  wire [SUBS-1:0] sub_err_valid;
  wire [SUBS-1:0] sub_err_uncorrectable;
  wire [SUBS*(YL2_WAY_W+1)-1:0] sub_err_way_beat;
  wire [SUBS*YL2_LINE_W-1:0] sub_err_line;
  wire [SUBS-1:0] sub_evt_corr;
  wire [SUBS-1:0] sub_evt_uncorr;
  wire [SUBS*YL2_WORD_CHECK_W-1:0] sub_err_syndrome;
  wire [SUBS-1:0] sub_err_pop;

  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUBS-1:0] sub_lane_beat;
  wire [SUBS-1:0] sub_report_overflow;
  wire [SUBS-1:0] sub_op_start;
  wire [SUBS*LOC_W-1:0] sub_op_start_loc;
  /* verilator lint_on UNUSEDSIGNAL */

  // line buffer control to the data slices
  wire fill_take;
  wire [LB_W:0] fill_slot;
  wire [LB_W:0] snoop_slot;
  wire [SUBS*LB_BEATS-1:0] sub_lb_pick;
  wire lane_load;
  wire [LB_W:0] lane_slot;
  wire lane_array_q;
  wire [1:0] lane_sub_q;
  wire [1:0] wb_sub;

  // line buffers, grant lane, victim and error arbitration
  yl2_data_ctl #(
      .SETS  (SETS),
      .AMO_EN(AMO_EN)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .tp_dreq_valid_t4(tp_dreq_valid_t4),
      .tp_dreq_op_t4(tp_dreq_op_t4),
      .tp_dreq_line_t4(tp_dreq_line_t4),
      .tp_dreq_set_t4(tp_dreq_set_t4),
      .tp_dreq_way_t4(tp_dreq_way_t4),
      .tp_dreq_gnt_hdr_t4(tp_dreq_gnt_hdr_t4),
      .dt_hold(dt_hold),
      .ms_fill_valid(ms_fill_valid),
      .ms_fill_set(ms_fill_set),
      .ms_fill_way(ms_fill_way),
      .ms_fill_beat(ms_fill_beat),
      .ms_fill_poison(ms_fill_poison),
      .ms_fill_write(ms_fill_write),
      .ms_fill_forward(ms_fill_forward),
      .ms_fill_gnt_hdr(ms_fill_gnt_hdr),
      .ms_dreq_valid(ms_dreq_valid),
      .dt_ms_ready(dt_ms_ready),
      .ms_dreq_line(ms_dreq_line),
      .ms_dreq_set(ms_dreq_set),
      .ms_dreq_way(ms_dreq_way),
      .ms_dreq_gnt_hdr(ms_dreq_gnt_hdr),
      .sn_sdata_valid(sn_sdata_valid),
      .sn_sdata_set(sn_sdata_set),
      .sn_sdata_way(sn_sdata_way),
      .sn_sdata_beat(sn_sdata_beat),
      .sn_sdata_poison(sn_sdata_poison),
      .sn_sdata_forward(sn_sdata_forward),
      .sn_sdata_gnt_hdr(sn_sdata_gnt_hdr),
      .dt_sdata_free(dt_sdata_free),
      .dt_fill_free(dt_fill_free),
      .dt_wb_valid(dt_wb_valid),
      .dt_wb_idx(dt_wb_idx),
      .dt_wb_beat(dt_wb_beat),
      .dt_wb_poison(dt_wb_poison),
      .dt_gntd_valid(dt_gntd_valid),
      .dt_gntd_hdr(dt_gntd_hdr),
      .dt_gntd_poison(dt_gntd_poison),
      .dt_gntd_last(dt_gntd_last),
      .dt_err_valid(dt_err_valid),
      .dt_err_uncorrectable(dt_err_uncorrectable),
      .dt_err_line(dt_err_line),
      .dt_err_way(dt_err_way),
      .dt_err_beat(dt_err_beat),
      .dt_err_syndrome(dt_err_syndrome),
      .dt_evt_corr(dt_evt_corr),
      .dt_evt_uncorr(dt_evt_uncorr),
      .sub_push_valid(sub_push_valid),
      .sub_push_op(sub_push_op),
      .sub_push_line(sub_push_line),
      .sub_push_loc(sub_push_loc),
      .sub_push_hdr(sub_push_hdr),
      .sub_push_dep(sub_push_dep),
      .sub_rq_wptr(sub_rq_wptr),
      .sub_rq_live(sub_rq_live),
      .sub_rq_loc(sub_rq_loc),
      .sub_rq_count(sub_rq_count),
      .sub_rq_pop(sub_rq_pop),
      .sub_rq_pop_idx(sub_rq_pop_idx),
      .lb_done_now(lb_done_now),
      .sub_lb_req(sub_lb_req),
      .sub_lb_row(sub_lb_row),
      .sub_lb_poison(sub_lb_poison),
      .sub_lb_take(sub_lb_take),
      .sub_rq_urgent(sub_rq_urgent),
      .sub_lane_req(sub_lane_req),
      .sub_lane_grant(sub_lane_grant),
      .sub_head_hdr(sub_head_hdr),
      .sub_lane_poison(sub_lane_poison),
      .sub_wb_req(sub_wb_req),
      .sub_wb_grant(sub_wb_grant),
      .sub_wb_valid(sub_wb_valid),
      .sub_wb_idx(sub_wb_idx),
      .sub_wb_beat(sub_wb_beat),
      .sub_wb_poison(sub_wb_poison),
      .sub_err_valid(sub_err_valid),
      .sub_err_uncorrectable(sub_err_uncorrectable),
      .sub_err_way_beat(sub_err_way_beat),
      .sub_err_line(sub_err_line),
      .sub_err_syndrome(sub_err_syndrome),
      .sub_err_pop(sub_err_pop),
      .sub_evt_corr(sub_evt_corr),
      .sub_evt_uncorr(sub_evt_uncorr),
      .fill_take(fill_take),
      .fill_slot(fill_slot),
      .snoop_slot(snoop_slot),
      .sub_lb_pick(sub_lb_pick),
      .lane_load(lane_load),
      .lane_slot(lane_slot),
      .lane_array_q(lane_array_q),
      .lane_sub_q(lane_sub_q),
      .wb_sub(wb_sub)
  );

  // line buffer data slices
  genvar slice;
  genvar sub;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : gen_slice
      wire [SUBS*SLICE_W-1:0] pick_data;
      wire [SUBS*SLICE_W-1:0] lane_data;
      wire [SUBS*SLICE_W-1:0] wb_data;

      for (sub = 0; sub < SUBS; sub = sub + 1) begin : gen_bits
        assign sub_lb_data[sub*YL2_DATA_W+slice*SLICE_W+:SLICE_W] = pick_data[sub*SLICE_W+:SLICE_W];
        assign lane_data[sub*SLICE_W+:SLICE_W] = sub_lane_data[sub*YL2_DATA_W+slice*SLICE_W+:SLICE_W];
        assign wb_data[sub*SLICE_W+:SLICE_W] = sub_wb_data[sub*YL2_DATA_W+slice*SLICE_W+:SLICE_W];
      end

      yl2_data_lbuf #(
          .WIDTH   (SLICE_W),
          .LB_BEATS(LB_BEATS),
          .SUBS    (SUBS)
      ) u_lbuf (
          .clk          (clk),
          .fill_write   (fill_take),
          .fill_slot    (fill_slot),
          .fill_data    (ms_fill_data[slice*SLICE_W+:SLICE_W]),
          .snoop_write  (sn_sdata_valid),
          .snoop_slot   (snoop_slot),
          .snoop_data   (sn_sdata_data[slice*SLICE_W+:SLICE_W]),
          .sub_pick     (sub_lb_pick),
          .sub_data     (pick_data),
          .lane_load    (lane_load),
          .lane_slot    (lane_slot),
          .lane_array   (lane_array_q),
          .lane_sub     (lane_sub_q),
          .sub_lane_data(lane_data),
          .gntd_data    (dt_gntd_data[slice*SLICE_W+:SLICE_W]),
          .wb_sub       (wb_sub),
          .sub_wb_data  (wb_data),
          .wb_data      (dt_wb_data[slice*SLICE_W+:SLICE_W])
      );
    end
  endgenerate

  // sub-banks
  generate
    for (sub = 0; sub < SUBS; sub = sub + 1) begin : gen_sub
      wire ram_en;
      wire ram_we;
      wire [ROW_W-1:0] ram_addr;
      wire [CODE_W-1:0] ram_wdata;
      wire [CODE_W-1:0] ram_rdata;

      yl2_ram_sp #(
          .WIDTH(CODE_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata)
      );

      yl2_data_sub #(
          .SET_HI_W(SET_HI_W),
          .AMO_EN  (AMO_EN),
          .RQ_DEPTH(RQ_DEPTH),
          .LB_BEATS(LB_BEATS)
      ) u_sub (
          .clk(clk),
          .rst_n(rst_n),
          .push_valid(sub_push_valid[sub]),
          .push_op(sub_push_op[sub*3+:3]),
          .push_line(sub_push_line[sub*YL2_LINE_W+:YL2_LINE_W]),
          .push_set_hi(sub_push_loc[sub*LOC_W+YL2_WAY_W+:SET_HI_W]),
          .push_way(sub_push_loc[sub*LOC_W+:YL2_WAY_W]),
          .push_data(tp_dreq_data_t4),
          .push_mask(tp_dreq_mask_t4),
          .push_poison(tp_dreq_poison_t4),
          .push_hdr(sub_push_hdr[sub*YL2_GNT_HDR_W+:YL2_GNT_HDR_W]),
          .push_wb_idx(tp_dreq_wb_idx_t4),
          .push_amo_op(tp_dreq_amo_op_t4),
          .push_amo_size(tp_dreq_amo_size_t4),
          .push_amo_offset(tp_dreq_amo_offset_t4),
          .push_dep(sub_push_dep[sub*LB_BEATS+:LB_BEATS]),
          .rq_wptr(sub_rq_wptr[sub*RQ_W+:RQ_W]),
          .rq_live(sub_rq_live[sub*RQ_DEPTH+:RQ_DEPTH]),
          .rq_loc(sub_rq_loc[sub*RQ_DEPTH*LOC_W+:RQ_DEPTH*LOC_W]),
          .rq_count(sub_rq_count[sub*COUNT_W+:COUNT_W]),
          .rq_pop(sub_rq_pop[sub]),
          .rq_pop_idx(sub_rq_pop_idx[sub*RQ_W+:RQ_W]),
          .lb_done(lb_done_now),
          .lb_req(sub_lb_req[sub]),
          .lb_row(sub_lb_row[sub*ROW_W+:ROW_W]),
          .lb_data(sub_lb_data[sub*YL2_DATA_W+:YL2_DATA_W]),
          .lb_poison(sub_lb_poison[sub]),
          .lb_take(sub_lb_take[sub]),
          .rq_urgent(sub_rq_urgent[sub]),
          .lane_req(sub_lane_req[sub]),
          .lane_grant(sub_lane_grant[sub]),
          .head_hdr(sub_head_hdr[sub*YL2_GNT_HDR_W+:YL2_GNT_HDR_W]),
          .lane_data(sub_lane_data[sub*YL2_DATA_W+:YL2_DATA_W]),
          .lane_poison(sub_lane_poison[sub]),
          .wb_req(sub_wb_req[sub]),
          .wb_grant(sub_wb_grant[sub]),
          .wb_valid(sub_wb_valid[sub]),
          .wb_idx(sub_wb_idx[sub*YL2_WB_W+:YL2_WB_W]),
          .wb_beat(sub_wb_beat[sub]),
          .wb_data(sub_wb_data[sub*YL2_DATA_W+:YL2_DATA_W]),
          .wb_poison(sub_wb_poison[sub]),
          .err_valid(sub_err_valid[sub]),
          .err_uncorrectable(sub_err_uncorrectable[sub]),
          .err_way_beat(sub_err_way_beat[sub*(YL2_WAY_W+1)+:YL2_WAY_W+1]),
          .err_line(sub_err_line[sub*YL2_LINE_W+:YL2_LINE_W]),
          .err_syndrome(sub_err_syndrome[sub*YL2_WORD_CHECK_W+:YL2_WORD_CHECK_W]),
          .err_pop(sub_err_pop[sub]),
          .evt_corr(sub_evt_corr[sub]),
          .evt_uncorr(sub_evt_uncorr[sub]),
          .ram_en(ram_en),
          .ram_we(ram_we),
          .ram_addr(ram_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(ram_rdata),
          .lane_beat(sub_lane_beat[sub]),
          .report_overflow(sub_report_overflow[sub]),
          .op_start(sub_op_start[sub]),
          .op_start_loc(sub_op_start_loc[sub*LOC_W+:LOC_W])
      );
    end
  endgenerate

endmodule
