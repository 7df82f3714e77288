module yl2_data_sva #(
    parameter int SETS = 512,
    parameter int AMO_EN = 1,
    parameter int SUBS = 4,
    parameter int RQ_DEPTH = 12,
    parameter int LB_LINES = 8,
    parameter int LB_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic tp_dreq_valid_t4,
    input logic [2:0] tp_dreq_op_t4,
    input logic ms_dreq_valid,
    input logic dt_ms_ready,
    input logic [$clog2(SETS)-1:0] ms_dreq_set,
    input logic [3:0] ms_dreq_way,
    input logic [52:0] ms_dreq_gnt_hdr,
    input logic ms_fill_write,
    input logic [$clog2(SETS)-1:0] ms_fill_set,
    input logic [3:0] ms_fill_way,
    input logic sn_sdata_valid,
    input logic [$clog2(SETS)-1:0] sn_sdata_set,
    input logic [3:0] sn_sdata_way,
    input logic dt_sdata_free,
    input logic dt_gntd_valid,
    input logic [52:0] dt_gntd_hdr,
    input logic dt_gntd_last,
    input logic dt_wb_valid,
    input logic [SUBS-1:0] sub_push_valid,
    input logic [SUBS*$clog2(RQ_DEPTH+1)-1:0] sub_rq_count,
    input logic [SUBS-1:0] sub_rq_pop,
    input logic [SUBS*$clog2(RQ_DEPTH)-1:0] sub_rq_pop_idx,
    input logic [SUBS*$clog2(RQ_DEPTH)-1:0] sub_rq_wptr,
    input logic [SUBS*RQ_DEPTH-1:0] sub_rq_live,
    input logic [SUBS*RQ_DEPTH*$clog2(SETS*4)-1:0] sub_rq_loc,
    input logic [SUBS-1:0] sub_wb_valid,
    input logic [SUBS-1:0] sub_lane_beat,
    input logic [SUBS-1:0] sub_report_overflow,
    input logic [SUBS-1:0] sub_op_start,
    input logic [SUBS-1:0] sub_lb_take,
    input logic [SUBS-1:0] sub_lb_req,
    input logic fill_overflow,
    input logic snoop_overflow,
    input logic fill_take,
    input logic snoop_new,
    input logic [LB_W:0] fill_slot,
    input logic [LB_W:0] snoop_slot,
    input logic [LB_LINES*2-1:0] lb_pending,
    input logic [LB_LINES*2-1:0] lb_done_now,
    input logic lane_valid_q,
    input logic lane_array_q,
    input logic [1:0] lane_sub_q
);

  localparam int SW = $clog2(SETS);
  localparam int LOC_W = SW + 2;

  localparam int RQ_W = $clog2(RQ_DEPTH);
  localparam int COUNT_W = $clog2(RQ_DEPTH + 1);
  localparam int LB_BEATS = LB_LINES * 2;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // queues and buffers
  for (genvar k = 0; k < SUBS; k++) begin : gen_queue
    a_rq_overflow :
    assert property (sub_push_valid[k] && !sub_rq_pop[k] |->
                     sub_rq_count[k*COUNT_W+:COUNT_W] < RQ_DEPTH);
    a_rq_underflow :
    assert property (sub_rq_pop[k] |-> sub_rq_count[k*COUNT_W+:COUNT_W] != 0);
  end

  a_fill_overflow :
  assert property (!fill_overflow);
  a_snoop_overflow :
  assert property (!snoop_overflow);
  a_report_overflow :
  assert property (sub_report_overflow == '0);

  // snoop line buffers are credited by yl2_snoop, so at most four are ever open
  int snoop_lines;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snoop_lines <= 0;
    else snoop_lines <= snoop_lines + int'(sn_sdata_valid && snoop_new) - int'(dt_sdata_free);
  end
  a_snoop_credit :
  assert property (snoop_lines >= 0 && snoop_lines <= 4);

  // line buffer writes go through a sub-bank port exactly when requested
  a_lb_take :
  assert property ((sub_lb_take & ~sub_lb_req) == '0);

  // mshr read handshake
  a_ms_dreq_hold :
  assert property (ms_dreq_valid && !dt_ms_ready |=> ms_dreq_valid && $stable(
      ms_dreq_set
  ) && $stable(
      ms_dreq_way
  ) && $stable(
      ms_dreq_gnt_hdr
  ));

  // grant lane beats come in pairs with one header
  a_gntd_pair :
  assert property (dt_gntd_valid && !dt_gntd_last |=> dt_gntd_valid && dt_gntd_last && $stable(
      dt_gntd_hdr
  ));
  a_gntd_last :
  assert property (dt_gntd_valid && dt_gntd_last |-> $past(dt_gntd_valid && !dt_gntd_last));
  a_gntd_array :
  assert property (lane_valid_q && lane_array_q |-> sub_lane_beat[lane_sub_q]);
  a_lane_beat_used :
  assert property (sub_lane_beat != '0 |-> lane_valid_q && lane_array_q &&
                   sub_lane_beat == (SUBS'(1) << lane_sub_q));

  // one victim beat per cycle
  a_wb_onehot :
  assert property ($onehot0(sub_wb_valid));
  a_wb_valid :
  assert property (dt_wb_valid == (sub_wb_valid != '0));

  // atomics only with the ALU
  a_amo_en :
  assert property (tp_dreq_valid_t4 && tp_dreq_op_t4 == 3'd3 |-> AMO_EN != 0);

  // location order: every access is stamped on arrival, and no write or
  // request may pass an older one to the same location
  longint unsigned cycle;
  longint unsigned rq_stamp[SUBS][RQ_DEPTH];
  longint unsigned lb_stamp[LB_BEATS];
  logic [1:0] lb_sub[LB_BEATS];
  logic [LOC_W-1:0] lb_loc[LB_BEATS];
  logic ms_accept;

  assign ms_accept = ms_dreq_valid && dt_ms_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      for (int s = 0; s < LB_BEATS; s++) begin
        if (lb_done_now[s]) begin
          for (int j = 0; j < RQ_DEPTH; j++) begin
            automatic int k = lb_sub[s];
            automatic
            logic
            queued = sub_rq_live[k*RQ_DEPTH+j] ||
                (sub_rq_pop[k] && sub_rq_pop_idx[k*RQ_W+:RQ_W] == RQ_W'(j));
            a_lb_after_rq :
            assert (!(queued && sub_rq_loc[(k*RQ_DEPTH+j)*LOC_W+:LOC_W] == lb_loc[s] &&
                      rq_stamp[k][j] < lb_stamp[s]))
            else $error("line buffer beat %0d written ahead of an older request", s);
          end
          for (int t = 0; t < LB_BEATS; t++) begin
            a_lb_after_lb :
            assert (!(t != s && lb_pending[t] && (t % 2) == (s % 2) && lb_sub[t] == lb_sub[s] &&
                      lb_loc[t] == lb_loc[s] && lb_stamp[t] < lb_stamp[s]))
            else $error("line buffer beat %0d written ahead of beat %0d", s, t);
          end
        end
      end

      for (int k = 0; k < SUBS; k++) begin
        if (sub_op_start[k]) begin
          automatic int head = sub_rq_pop_idx[k*RQ_W+:RQ_W];
          automatic logic [LOC_W-1:0] loc = sub_rq_loc[(k*RQ_DEPTH+head)*LOC_W+:LOC_W];
          for (int t = 0; t < LB_BEATS; t++) begin
            a_rq_after_lb :
            assert (!(lb_pending[t] && lb_sub[t] == 2'(k) && lb_loc[t] == loc &&
                      lb_stamp[t] < rq_stamp[k][head]))
            else $error("sub-bank %0d request started ahead of line buffer beat %0d", k, t);
          end
        end
      end

      // requests are older than fills, and fills older than snoop data, within a cycle
      for (int k = 0; k < SUBS; k++) begin
        if (sub_push_valid[k]) begin
          rq_stamp[k][sub_rq_wptr[k*RQ_W+:RQ_W]] <=
              cycle * 4 + ((ms_accept && ms_dreq_set[1:0] == 2'(k)) ? 1 : 0);
        end
      end
      if (fill_take && ms_fill_write) begin
        lb_stamp[fill_slot] <= cycle * 4 + 2;
        lb_sub[fill_slot]   <= ms_fill_set[1:0];
        lb_loc[fill_slot]   <= {ms_fill_set[SW-1:2], ms_fill_way};
      end
      if (sn_sdata_valid) begin
        lb_stamp[snoop_slot] <= cycle * 4 + 3;
        lb_sub[snoop_slot]   <= sn_sdata_set[1:0];
        lb_loc[snoop_slot]   <= {sn_sdata_set[SW-1:2], sn_sdata_way};
      end
    end
  end

endmodule

bind yl2_data yl2_data_sva #(
    .SETS  (SETS),
    .AMO_EN(AMO_EN)
) u_yl2_data_sva (
    .clk(clk),
    .rst_n(rst_n),
    .tp_dreq_valid_t4(tp_dreq_valid_t4),
    .tp_dreq_op_t4(tp_dreq_op_t4),
    .ms_dreq_valid(ms_dreq_valid),
    .dt_ms_ready(dt_ms_ready),
    .ms_dreq_set(ms_dreq_set),
    .ms_dreq_way(ms_dreq_way),
    .ms_dreq_gnt_hdr(ms_dreq_gnt_hdr),
    .ms_fill_write(ms_fill_write),
    .ms_fill_set(ms_fill_set),
    .ms_fill_way(ms_fill_way),
    .sn_sdata_valid(sn_sdata_valid),
    .sn_sdata_set(sn_sdata_set),
    .sn_sdata_way(sn_sdata_way),
    .dt_sdata_free(dt_sdata_free),
    .dt_gntd_valid(dt_gntd_valid),
    .dt_gntd_hdr(dt_gntd_hdr),
    .dt_gntd_last(dt_gntd_last),
    .dt_wb_valid(dt_wb_valid),
    .sub_push_valid(sub_push_valid),
    .sub_rq_count(sub_rq_count),
    .sub_rq_pop(sub_rq_pop),
    .sub_rq_pop_idx(sub_rq_pop_idx),
    .sub_rq_wptr(sub_rq_wptr),
    .sub_rq_live(sub_rq_live),
    .sub_rq_loc(sub_rq_loc),
    .sub_wb_valid(sub_wb_valid),
    .sub_lane_beat(sub_lane_beat),
    .sub_report_overflow(sub_report_overflow),
    .sub_op_start(sub_op_start),
    .sub_lb_take(sub_lb_take),
    .sub_lb_req(sub_lb_req),
    .fill_overflow(u_ctl.fill_overflow),
    .snoop_overflow(u_ctl.snoop_overflow),
    .fill_take(fill_take),
    .snoop_new(u_ctl.snoop_new),
    .fill_slot(fill_slot),
    .snoop_slot(snoop_slot),
    .lb_pending(u_ctl.lb_pending),
    .lb_done_now(lb_done_now),
    .lane_valid_q(u_ctl.lane_valid_q),
    .lane_array_q(lane_array_q),
    .lane_sub_q(lane_sub_q)
);

module yl2_data_sub_sva (
    input logic clk,
    input logic rst_n,
    input logic s1_valid,
    input logic s1_scrub,
    input logic s1_lane,
    input logic s1_wb,
    input logic s1_fix,
    input logic s2_valid,
    input logic s2_scrub,
    input logic s2_err,
    input logic s2_stale,
    input logic [7:0] s2_word_poison,
    input logic s2_fix,
    input logic s2_corrected,
    input logic s2_uncorrectable,
    input logic [2:0] seq_kind,
    input logic seq_active,
    input logic ram_en,
    input logic ram_we,
    input logic [15:0] ram_addr,
    input logic [15:0] s2_row,
    input logic [7:0] write_poison,
    input logic evt_corr,
    input logic evt_uncorr,
    input logic err_push,
    input logic fix_push
);

  localparam logic [2:0] KIND_SCRUB = 3'd4;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a scrub reads for itself only
  a_scrub_silent :
  assert property (s1_valid && s1_scrub |-> !s1_lane && !s1_wb && !s1_fix);

  // a scrub read with an error writes the beat back in the same cycle, its uncorrectable words poisoned
  a_scrub_write :
  assert property (s2_valid && s2_scrub && s2_err && !s2_stale |->
                   ram_en && ram_we && ram_addr == s2_row && write_poison == s2_word_poison);
  a_scrub_clean :
  assert property (s2_valid && s2_scrub && !s2_err && seq_active && seq_kind == KIND_SCRUB |->
                   !(ram_en && ram_we && ram_addr == s2_row));
  a_scrub_reported :
  assert property (s2_valid && s2_scrub && s2_err |-> err_push && !fix_push);

  // events follow the decoder, and fixup re-reads are not counted twice
  a_evt_corr :
  assert property (evt_corr == (s2_valid && !s2_fix && s2_corrected));
  a_evt_uncorr :
  assert property (evt_uncorr == (s2_valid && !s2_fix && s2_uncorrectable));
  a_evt_error :
  assert property (evt_corr || evt_uncorr |-> s2_err);

endmodule

bind yl2_data_sub yl2_data_sub_sva u_yl2_data_sub_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s1_valid(s1_valid),
    .s1_scrub(s1_scrub),
    .s1_lane(s1_lane),
    .s1_wb(s1_wb),
    .s1_fix(s1_fix),
    .s2_valid(s2_valid),
    .s2_scrub(s2_scrub),
    .s2_err(s2_err),
    .s2_stale(s2_stale),
    .s2_word_poison(8'(s2_word_poison)),
    .s2_fix(s2_fix),
    .s2_corrected(s2_corrected),
    .s2_uncorrectable(s2_uncorrectable),
    .seq_kind(seq_kind),
    .seq_active(seq_active),
    .ram_en(ram_en),
    .ram_we(ram_we),
    .ram_addr(16'(ram_addr)),
    .s2_row(16'(s2_row)),
    .write_poison(8'(write_poison)),
    .evt_corr(evt_corr),
    .evt_uncorr(evt_uncorr),
    .err_push(err_push),
    .fix_push(fix_push)
);
