module yl2_tagpipe_stage #(
    parameter SETS = 512
) (
    input clk,
    input rst_n,

    // T0 holds and grant credits
    input        dir_init_done,
    input        dt_hold,
    input  [8:0] xb_gntd_credit,
    input  [8:0] xb_gntn_credit,
    input  [7:0] sn_block_src,
    input        ms_gntd_take,
    input  [3:0] ms_gntd_dest,
    input  [8:0] ms_gntd_wait,
    output [8:0] tp_gntd_avail,
    output [8:0] tp_gntn_avail,

    // input queue and service choice at T0
    output            inq_enable_t0,
    output reg [ 8:0] gntd_ok_t0,
    output reg [ 8:0] gntn_ok_t0,
    output     [ 8:0] block_t0,
    input             inq_valid_t0,
    input      [ 5:0] pick_slot_t0,
    input      [61:0] inq_hdr_t0,
    input             pick_evict_t0,
    input             pick_ecc_replayed_t0,
    input             pick_owner_t0,
    input             pick_take_gntd_t0,
    input             pick_take_gntn_t0,
    input             svc_valid_t0,
    input             svc_force_t0,
    output            svc_pick_t0,
    input      [41:0] svc_line_t0,
    input      [ 1:0] svc_kind_t0,
    input      [ 1:0] svc_op_t0,
    input             svc_ecc_replayed_t0,

    // tag and state arrays
    output                            tp_dir_ren_t0,
    output [        $clog2(SETS)-1:0] tp_dir_raddr_t0,
    input  [16*(48-$clog2(SETS))-1:0] dir_tag_code_t1,
    input  [               16*21-1:0] dir_state_code_t1,
    input  [                    15:0] dir_oos_t1,
    output                            tp_dir_wen,
    output [        $clog2(SETS)-1:0] tp_dir_waddr,
    output [                    15:0] tp_dir_tag_wmask,
    output [16*(41-$clog2(SETS))-1:0] tp_dir_tag_wdata,
    output [                    15:0] tp_dir_state_wmask,
    output [               16*15-1:0] tp_dir_state_wdata,
    output [                    15:0] tp_dir_oos_wmask,
    output [                    15:0] tp_dir_oos_wdata,

    // entry lookup and wake events
    output [            41:0] tp_cam_line_t2,
    output [$clog2(SETS)-1:0] tp_cam_set_t2,
    input                     ms_cam_hit_t2,
    input  [             5:0] ms_cam_idx_t2,
    input                     ms_cam_victim_t2,
    input                     ms_cam_mergeable_t2,
    input                     ms_cam_adopt_t2,
    input                     ms_cam_held_t2,
    input  [            15:0] ms_set_ways_t2,
    input                     ms_retire_valid,
    input  [             5:0] ms_retire_idx,
    input  [$clog2(SETS)-1:0] ms_retire_set,
    input                     ms_held_valid,
    input  [             5:0] ms_held_idx,
    input                     mm_wb_freed,
    input                     flush_wb_release,
    input                     mnt_wb_release,
    output                    inq_wb_freed,

    // lookup in T3
    output reg                            t3_valid,
    output reg [                    61:0] t3_hdr,
    output     [                    41:0] t3_line,
    output reg [                     5:0] t3_slot,
    output reg                            t3_evict,
    output reg                            t3_ecc_replayed,
    output reg                            t3_owner,
    output reg                            t3_took_gntd,
    output reg                            t3_took_gntn,
    output reg                            t3_service,
    output reg [                     1:0] t3_svc_kind,
    output reg [                     1:0] t3_svc_op,
    output                                t3_svc_valid,
    output                                t3_svc_real_line,
    output                                done_valid_t3,
    output reg [16*(41-$clog2(SETS))-1:0] row_tag_t3,
    output reg [               16*15-1:0] row_state_t3,
    output     [                    15:0] row_oos_t3,
    output                                hit_t3,
    output     [                    15:0] hit_onehot_t3,
    output reg [                     3:0] t3_hit_way,
    output     [                    15:0] tag_err_single_t3,
    output     [                    15:0] tag_err_double_t3,
    output     [                    15:0] state_err_single_t3,
    output     [                    15:0] state_err_double_t3,
    output reg [                     3:0] t3_err_way,
    output reg [                     7:0] t3_err_syndrome,
    output                                ecc_stale_t3,
    output reg                            t3_cam_hit,
    output reg [                     5:0] t3_cam_idx,
    output reg                            t3_cam_victim,
    output reg                            t3_cam_mergeable,
    output reg                            t3_cam_adopt,
    output reg                            t3_cam_held,
    output reg [                    15:0] t3_set_ways,
    output reg                            t3_same_line,
    output reg                            t3_same_set,
    output reg                            t3_race_entry,
    output reg                            t3_race_maint,
    output reg                            t3_race_any,
    output reg                            t3_race_set,
    output reg                            t3_race_wb,

    // decision of T3
    input                            return_gntd_t3,
    input                            return_gntn_t3,
    input                            row_write_t3,
    input                            row_repair_t3,
    input [                    15:0] row_tag_mask_t3,
    input [16*(41-$clog2(SETS))-1:0] row_tag_data_t3,
    input [                    15:0] row_state_mask_t3,
    input [               16*15-1:0] row_state_data_t3,
    input [                    15:0] row_oos_mask_t3,
    input                            dreq_valid_t3,
    input [                     2:0] dreq_op_t3,
    input [                     3:0] dreq_way_t3,
    input [                    41:0] dreq_line_t3,
    input [                     1:0] grant_state_t3,
    input                            grant_error_t3,
    input                            gntn_valid_t3,
    input                            err_valid_t3,
    input [                     3:0] err_kind_t3,
    input [                    47:0] err_addr_t3,
    input [                     3:0] err_way_t3,
    input [                     7:0] err_syndrome_t3,
    input [                    14:0] event_t3,
    input                            tp_alloc_valid_t3,
    input [                     1:0] tp_alloc_kind_t3,
    input [                     3:0] tp_alloc_way_t3,
    input                            tp_merge_valid_t3,
    input [                     5:0] tp_merge_idx_t3,
    input [                     5:0] ms_alloc_idx,
    input [                     4:0] mm_wb_free_idx,

    // lookup in T4
    output reg        t4_alloc_valid,
    output reg [ 1:0] t4_alloc_kind,
    output reg [ 5:0] t4_alloc_idx,
    output reg [ 3:0] t4_alloc_way,
    output reg        t4_merge_valid,
    output reg [ 5:0] t4_merge_idx,
    output reg        tp_err_valid,
    output reg [ 3:0] tp_err_kind,
    output reg [47:0] tp_err_addr,
    output reg [ 3:0] tp_err_way,
    output reg [ 7:0] tp_err_syndrome,
    output reg [14:0] tp_event,

    // data requests and grants
    output                    tp_dreq_valid_t4,
    output [             2:0] tp_dreq_op_t4,
    output [            41:0] tp_dreq_line_t4,
    output [$clog2(SETS)-1:0] tp_dreq_set_t4,
    output [             3:0] tp_dreq_way_t4,
    output [            52:0] tp_dreq_gnt_hdr_t4,
    output [             4:0] tp_dreq_wb_idx_t4,
    output [             3:0] tp_dreq_amo_op_t4,
    output                    tp_dreq_amo_size_t4,
    output [             5:0] tp_dreq_amo_offset_t4,
    input                     ms_gntn_valid,
    output                    tp_gntn_ready,
    input  [            52:0] ms_gntn_hdr,
    output                    bk_gntn_valid,
    output [            52:0] bk_gntn_hdr,
    output                    tp_gnt_issue_valid_t4,
    output [             3:0] tp_gnt_issue_dest_t4,

    // completion writes
    input                     ms_cmp_valid,
    output                    tp_cmp_ready,
    input  [             5:0] ms_cmp_idx,
    input  [$clog2(SETS)-1:0] ms_cmp_set,
    input  [             3:0] ms_cmp_way,
    input                     ms_cmp_tag_we,
    input                     ms_cmp_tag_valid,
    input  [            41:0] ms_cmp_line,
    input  [            14:0] ms_cmp_dir,
    output                    tp_cmp_done_valid,
    output [             5:0] tp_cmp_done_idx
);

  // the shared constants are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  `include "yl2_tagpipe_func.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SW = $clog2(SETS);
  localparam WAYS = YL2_WAYS;
  localparam TAG_W = 40 - SW;
  localparam TAG_DATA_W = TAG_W + 1;
  localparam TAG_CODE_W = TAG_DATA_W + YL2_WORD_CHECK_W;
  localparam DIR_W = YL2_DIR_W;
  localparam STATE_CODE_W = YL2_DIR_W + YL2_DIR_CHECK_W;
  localparam TAG_ROW_W = WAYS * TAG_DATA_W;
  localparam STATE_ROW_W = WAYS * DIR_W;
  localparam SRCS = YL2_SRCS;
  localparam CREDIT_W = 3;
  localparam WQ_W = YL2_MSHR_W + SW + YL2_WAY_W + 2 + TAG_W + DIR_W;
  localparam WQ_DEPTH = 4;
  localparam SET_LSB = YL2_OFFSET_W + YL2_BANK_W;

  // row write of this cycle, from T4 or the completion queue
  wire w_valid;
  wire [SW-1:0] w_set;
  wire [WAYS-1:0] w_tag_mask;
  wire [TAG_ROW_W-1:0] w_tag_data;
  wire [WAYS-1:0] w_state_mask;
  wire [STATE_ROW_W-1:0] w_state_data;
  wire [WAYS-1:0] w_oos_mask;
  wire [WAYS-1:0] w_oos_data;
  wire w_repair;

  // T0 hold sources
  wire wq_in_ready;
  wire wq_urgent;
  wire gntn_bubble;
  wire pick_enable_t0 = dir_init_done && wq_in_ready && !dt_hold && !wq_urgent && !gntn_bubble;

  // grant credits
  reg [CREDIT_W-1:0] gntd_count[0:SRCS-1];
  reg [CREDIT_W-1:0] gntn_count[0:SRCS-1];
  reg [SRCS-1:0] gntd_avail;
  reg [SRCS-1:0] gntn_avail;

  wire pick_valid_t0;
  wire [61:0] pick_hdr_t0;
  wire [3:0] pick_source_t0 = pick_hdr_t0[YL2_REQ_SRC_LSB+:YL2_SRC_W];

  wire [3:0] t3_source = t3_hdr[YL2_REQ_SRC_LSB+:YL2_SRC_W];

  reg [CREDIT_W-1:0] gntd_next[0:SRCS-1];
  reg [CREDIT_W-1:0] gntn_next[0:SRCS-1];
  reg [3:0] dest_id;
  integer dest;

  // a snoop waiting for its targets' grants to leave stops new grants to them
  wire [SRCS-1:0] blocked = {1'b0, sn_block_src};
  assign block_t0 = blocked;

  always @(*) begin
    for (dest = 0; dest < SRCS; dest = dest + 1) begin
      dest_id = dest[3:0];
      gntd_avail[dest] = (gntd_count[dest] != {CREDIT_W{1'b0}});
      gntn_avail[dest] = (gntn_count[dest] != {CREDIT_W{1'b0}});
      // the mshr's take has priority over T0, and T0 takes nothing while an entry waits
      gntd_ok_t0[dest] = gntd_avail[dest] && !blocked[dest] && !ms_gntd_wait[dest] &&
          !(ms_gntd_take && ms_gntd_dest == dest_id &&
            gntd_count[dest] == {{CREDIT_W - 1{1'b0}}, 1'b1});
      gntn_ok_t0[dest] = gntn_avail[dest] && !blocked[dest];
      gntd_next[dest] = gntd_count[dest] + {2'd0, xb_gntd_credit[dest]} +
          {2'd0, return_gntd_t3 && t3_source == dest_id} -
          {2'd0, ms_gntd_take && ms_gntd_dest == dest_id} -
          {2'd0, pick_take_gntd_t0 && pick_source_t0 == dest_id};
      gntn_next[dest] = gntn_count[dest] + {2'd0, xb_gntn_credit[dest]} +
          {2'd0, return_gntn_t3 && t3_source == dest_id} -
          {2'd0, pick_take_gntn_t0 && pick_source_t0 == dest_id};
    end
  end

  assign tp_gntd_avail = gntd_avail;
  assign tp_gntn_avail = gntn_avail;

  integer counter;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (counter = 0; counter < SRCS; counter = counter + 1) begin
        gntd_count[counter] <= (counter == SRCS - 1) ? YL2_IO_GNTD_SLOTS[CREDIT_W-1:0] :
            YL2_GNTD_SLOTS[CREDIT_W-1:0];
        gntn_count[counter] <= YL2_GNTN_SLOTS[CREDIT_W-1:0];
      end
    end else begin
      for (counter = 0; counter < SRCS; counter = counter + 1) begin
        gntd_count[counter] <= gntd_next[counter];
        gntn_count[counter] <= gntn_next[counter];
      end
    end
  end

  // input queue and T0 choice
  assign done_valid_t3 = t3_valid && !t3_service;

  // maintenance, flush and scrub take T0 when the queue has nothing or they waited too long
  assign inq_enable_t0 = pick_enable_t0 && !svc_force_t0;
  assign svc_pick_t0   = pick_enable_t0 && svc_valid_t0 && (svc_force_t0 || !inq_valid_t0);
  wire [61:0] svc_hdr_t0 = {
    {YL2_SRC_W{1'b0}},
    2'b00,
    {YL2_AMO_W{1'b0}},
    {YL2_OPC_W{1'b1}},
    svc_line_t0,
    {YL2_OFFSET_W{1'b0}}
  };

  assign pick_valid_t0 = inq_valid_t0 || svc_pick_t0;
  assign pick_hdr_t0   = svc_pick_t0 ? svc_hdr_t0 : inq_hdr_t0;

  assign inq_wb_freed    = mm_wb_freed || flush_wb_release || mnt_wb_release;

  assign tp_dir_ren_t0   = pick_valid_t0;
  assign tp_dir_raddr_t0 = pick_hdr_t0[SET_LSB+:SW];

  // T1
  reg        t1_valid;
  reg [ 5:0] t1_slot;
  reg [61:0] t1_hdr;
  reg        t1_evict;
  reg        t1_ecc_replayed;
  reg        t1_owner;
  reg        t1_took_gntd;
  reg        t1_took_gntn;
  reg        t1_service;
  reg [ 1:0] t1_svc_kind;
  reg [ 1:0] t1_svc_op;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_service      <= 1'b0;
      t1_svc_kind     <= 2'd0;
      t1_svc_op       <= 2'd0;
      t1_valid        <= 1'b0;
      t1_slot         <= 6'd0;
      t1_hdr          <= 62'd0;
      t1_evict        <= 1'b0;
      t1_ecc_replayed <= 1'b0;
      t1_owner        <= 1'b0;
      t1_took_gntd    <= 1'b0;
      t1_took_gntn    <= 1'b0;
    end else begin
      t1_service      <= svc_pick_t0;
      t1_svc_kind     <= svc_kind_t0;
      t1_svc_op       <= svc_op_t0;
      t1_valid        <= pick_valid_t0;
      t1_slot         <= pick_slot_t0;
      t1_hdr          <= pick_hdr_t0;
      t1_evict        <= pick_evict_t0 && !svc_pick_t0;
      t1_ecc_replayed <= svc_pick_t0 ? svc_ecc_replayed_t0 : pick_ecc_replayed_t0;
      t1_owner        <= !svc_pick_t0 && pick_owner_t0;
      t1_took_gntd    <= pick_take_gntd_t0;
      t1_took_gntn    <= pick_take_gntn_t0;
    end
  end

  // T2
  reg                         t2_valid;
  reg [                  5:0] t2_slot;
  reg [                 61:0] t2_hdr;
  reg                         t2_evict;
  reg                         t2_ecc_replayed;
  reg                         t2_owner;
  reg                         t2_took_gntd;
  reg                         t2_took_gntn;
  reg [  WAYS*TAG_CODE_W-1:0] t2_tag_code;
  reg [WAYS*STATE_CODE_W-1:0] t2_state_code;
  reg [             WAYS-1:0] t2_oos;
  reg                         t2_service;
  reg [                  1:0] t2_svc_kind;
  reg [                  1:0] t2_svc_op;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_service      <= 1'b0;
      t2_svc_kind     <= 2'd0;
      t2_svc_op       <= 2'd0;
      t2_valid        <= 1'b0;
      t2_slot         <= 6'd0;
      t2_hdr          <= 62'd0;
      t2_evict        <= 1'b0;
      t2_ecc_replayed <= 1'b0;
      t2_owner        <= 1'b0;
      t2_took_gntd    <= 1'b0;
      t2_took_gntn    <= 1'b0;
    end else begin
      t2_service      <= t1_service;
      t2_svc_kind     <= t1_svc_kind;
      t2_svc_op       <= t1_svc_op;
      t2_valid        <= t1_valid;
      t2_slot         <= t1_slot;
      t2_hdr          <= t1_hdr;
      t2_evict        <= t1_evict;
      t2_ecc_replayed <= t1_ecc_replayed;
      t2_owner        <= t1_owner;
      t2_took_gntd    <= t1_took_gntd;
      t2_took_gntn    <= t1_took_gntn;
    end
  end

  always @(posedge clk) begin
    t2_tag_code   <= dir_tag_code_t1;
    t2_state_code <= dir_state_code_t1;
    t2_oos        <= dir_oos_t1;
  end

  wire [41:0] line_t2 = t2_hdr[YL2_ADDR_W-1:YL2_OFFSET_W];
  wire [SW-1:0] set_t2 = t2_hdr[SET_LSB+:SW];
  wire [TAG_W-1:0] tag_t2 = t2_hdr[YL2_ADDR_W-1-:TAG_W];

  // check and compare on the corrected words
  wire [TAG_ROW_W-1:0] tag_fixed_t2;
  wire [STATE_ROW_W-1:0] state_fixed_t2;
  wire [WAYS*YL2_WORD_CHECK_W-1:0] tag_syndrome_t2;
  wire [WAYS*YL2_DIR_CHECK_W-1:0] state_syndrome_t2;
  wire [WAYS-1:0] tag_err_single_t2;
  wire [WAYS-1:0] tag_err_double_t2;
  wire [WAYS-1:0] state_err_single_t2;
  wire [WAYS-1:0] state_err_double_t2;
  wire [WAYS-1:0] way_match_t2;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_check
      wire tag_single;
      wire tag_double;
      wire tag_poison;
      wire state_single;
      wire state_double;
      wire state_poison;
      wire in_service = !t2_oos[way];

      yl2_secded_dec #(
          .DATA_W (TAG_DATA_W),
          .CHECK_W(YL2_WORD_CHECK_W)
      ) u_tag_dec (
          .code_in   (t2_tag_code[way*TAG_CODE_W+:TAG_CODE_W]),
          .data_out  (tag_fixed_t2[way*TAG_DATA_W+:TAG_DATA_W]),
          .syndrome  (tag_syndrome_t2[way*YL2_WORD_CHECK_W+:YL2_WORD_CHECK_W]),
          .err_single(tag_single),
          .err_double(tag_double),
          .poison    (tag_poison)
      );

      yl2_secded_dec #(
          .DATA_W (DIR_W),
          .CHECK_W(YL2_DIR_CHECK_W)
      ) u_state_dec (
          .code_in   (t2_state_code[way*STATE_CODE_W+:STATE_CODE_W]),
          .data_out  (state_fixed_t2[way*DIR_W+:DIR_W]),
          .syndrome  (state_syndrome_t2[way*YL2_DIR_CHECK_W+:YL2_DIR_CHECK_W]),
          .err_single(state_single),
          .err_double(state_double),
          .poison    (state_poison)
      );

      // a poison pattern is never written here, so it counts as uncorrectable
      assign tag_err_single_t2[way] = in_service && tag_single;
      assign tag_err_double_t2[way] = in_service && (tag_double || tag_poison);
      assign state_err_single_t2[way] = in_service && state_single;
      assign state_err_double_t2[way] = in_service && (state_double || state_poison);
      assign way_match_t2[way] = in_service && !tag_err_double_t2[way] &&
          tag_fixed_t2[way*TAG_DATA_W+TAG_W] &&
          (tag_fixed_t2[way*TAG_DATA_W+:TAG_W] == tag_t2);
    end
  endgenerate

  wire [WAYS-1:0] hit_onehot_t2 = lowest_set(way_match_t2);
  wire [WAYS-1:0] fatal_ways_t2 = tag_err_double_t2 | state_err_double_t2;
  wire [WAYS-1:0] single_ways_t2 = tag_err_single_t2 | state_err_single_t2;
  wire [WAYS-1:0] report_onehot_t2 = (fatal_ways_t2 != 16'd0) ? lowest_set(
      fatal_ways_t2
  ) : lowest_set(
      single_ways_t2
  );
  wire [3:0] report_way_t2 = onehot_way(report_onehot_t2);
  wire report_tag_t2 = |(report_onehot_t2 & (tag_err_single_t2 | tag_err_double_t2));
  wire [7:0] report_syndrome_t2 = report_tag_t2 ?
      {1'b0, tag_syndrome_t2[report_way_t2*YL2_WORD_CHECK_W+:YL2_WORD_CHECK_W]} :
      {2'b00, state_syndrome_t2[report_way_t2*YL2_DIR_CHECK_W+:YL2_DIR_CHECK_W]};

  // entry lookup
  assign tp_cam_line_t2 = line_t2;
  assign tp_cam_set_t2  = set_t2;

  // the lookup one ahead and wake events seen in T2
  wire same_line_t2 = t3_valid && (t3_hdr[YL2_ADDR_W-1:YL2_OFFSET_W] == line_t2);
  wire same_set_t2 = t3_valid && (t3_hdr[SET_LSB+:SW] == set_t2);
  // an entry that becomes held wakes its waiters like a retirement
  wire race_entry_t2 = ms_cam_hit_t2 && ((ms_retire_valid && (ms_retire_idx == ms_cam_idx_t2)) ||
      (ms_held_valid && (ms_held_idx == ms_cam_idx_t2)));
  wire race_maint_t2 = (ms_retire_valid && (ms_retire_idx == YL2_MSHR_MAINT)) ||
      (ms_held_valid && (ms_held_idx == YL2_MSHR_MAINT));
  wire race_set_t2 = ms_retire_valid && (ms_retire_set == set_t2);

  // rows written this cycle are merged on the way to T3
  wire w_hits_t2 = w_valid && (w_set == set_t2);
  wire [WAYS-1:0] w_tag_t2 = w_hits_t2 ? w_tag_mask : 16'd0;
  wire [WAYS-1:0] w_state_t2 = w_hits_t2 ? w_state_mask : 16'd0;
  wire [WAYS-1:0] w_oos_t2 = w_hits_t2 ? w_oos_mask : 16'd0;

  // The hit is compared on the array row, so a tag written in T2 or T3 (a
  // flush or maintenance drop at T4) cancels a hit on its way unless it still
  // holds the line. Otherwise the lookup would act on a way that is gone.
  wire [TAG_W-1:0] tag_t3 = t3_hdr[YL2_ADDR_W-1-:TAG_W];
  wire [WAYS-1:0] w_holds_t2;
  wire [WAYS-1:0] w_holds_t3;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_written
      wire [TAG_DATA_W-1:0] word = w_tag_data[way*TAG_DATA_W+:TAG_DATA_W];
      assign w_holds_t2[way] = word[TAG_W] && (word[TAG_W-1:0] == tag_t2);
      assign w_holds_t3[way] = word[TAG_W] && (word[TAG_W-1:0] == tag_t3);
    end
  endgenerate

  wire hit_lost_t2 = |(w_tag_t2 & hit_onehot_t2 & ~w_holds_t2);
  wire [WAYS-1:0] hit_kept_t2 = hit_lost_t2 ? 16'd0 : hit_onehot_t2;

  reg [TAG_ROW_W-1:0] tag_merged_t2;
  reg [STATE_ROW_W-1:0] state_merged_t2;
  always @(*) begin : merge_t2
    integer index;

    for (index = 0; index < WAYS; index = index + 1) begin
      tag_merged_t2[index*TAG_DATA_W+:TAG_DATA_W] = w_tag_t2[index] ?
          w_tag_data[index*TAG_DATA_W+:TAG_DATA_W] : tag_fixed_t2[index*TAG_DATA_W+:TAG_DATA_W];
      state_merged_t2[index*DIR_W+:DIR_W] = w_state_t2[index] ?
          w_state_data[index*DIR_W+:DIR_W] : state_fixed_t2[index*DIR_W+:DIR_W];
    end
  end

  // T3
  reg                   t3_hit;
  reg [           15:0] t3_hit_onehot;
  reg [           15:0] t3_tag_err_single;
  reg [           15:0] t3_tag_err_double;
  reg [           15:0] t3_state_err_single;
  reg [           15:0] t3_state_err_double;
  reg                   t3_repair_seen;
  reg [  TAG_ROW_W-1:0] t3_tag;
  reg [STATE_ROW_W-1:0] t3_state;
  reg [       WAYS-1:0] t3_oos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t3_service          <= 1'b0;
      t3_svc_kind         <= 2'd0;
      t3_svc_op           <= 2'd0;
      t3_valid            <= 1'b0;
      t3_slot             <= 6'd0;
      t3_hdr              <= 62'd0;
      t3_evict            <= 1'b0;
      t3_ecc_replayed     <= 1'b0;
      t3_owner            <= 1'b0;
      t3_took_gntd        <= 1'b0;
      t3_took_gntn        <= 1'b0;
      t3_hit              <= 1'b0;
      t3_hit_onehot       <= 16'd0;
      t3_hit_way          <= 4'd0;
      t3_tag_err_single   <= 16'd0;
      t3_tag_err_double   <= 16'd0;
      t3_state_err_single <= 16'd0;
      t3_state_err_double <= 16'd0;
      t3_err_way          <= 4'd0;
      t3_err_syndrome     <= 8'd0;
      t3_repair_seen      <= 1'b0;
      t3_cam_hit          <= 1'b0;
      t3_cam_idx          <= 6'd0;
      t3_cam_victim       <= 1'b0;
      t3_cam_mergeable    <= 1'b0;
      t3_cam_adopt        <= 1'b0;
      t3_cam_held         <= 1'b0;
      t3_set_ways         <= 16'd0;
      t3_same_line        <= 1'b0;
      t3_same_set         <= 1'b0;
      t3_race_entry       <= 1'b0;
      t3_race_maint       <= 1'b0;
      t3_race_any         <= 1'b0;
      t3_race_set         <= 1'b0;
      t3_race_wb          <= 1'b0;
    end else begin
      t3_service          <= t2_service;
      t3_svc_kind         <= t2_svc_kind;
      t3_svc_op           <= t2_svc_op;
      t3_valid            <= t2_valid;
      t3_slot             <= t2_slot;
      t3_hdr              <= t2_hdr;
      t3_evict            <= t2_evict;
      t3_ecc_replayed     <= t2_ecc_replayed;
      t3_owner            <= t2_owner;
      t3_took_gntd        <= t2_took_gntd;
      t3_took_gntn        <= t2_took_gntn;
      t3_hit              <= |hit_kept_t2;
      t3_hit_onehot       <= hit_kept_t2;
      t3_hit_way          <= onehot_way(hit_kept_t2);
      t3_tag_err_single   <= tag_err_single_t2 & ~w_tag_t2;
      t3_tag_err_double   <= tag_err_double_t2 & ~w_tag_t2;
      t3_state_err_single <= state_err_single_t2 & ~w_state_t2;
      t3_state_err_double <= state_err_double_t2 & ~w_state_t2;
      t3_err_way          <= report_way_t2;
      t3_err_syndrome     <= report_syndrome_t2;
      t3_repair_seen      <= w_hits_t2 && w_repair;
      t3_cam_hit          <= ms_cam_hit_t2;
      t3_cam_idx          <= ms_cam_idx_t2;
      t3_cam_victim       <= ms_cam_victim_t2;
      t3_cam_mergeable    <= ms_cam_mergeable_t2;
      t3_cam_adopt        <= ms_cam_adopt_t2;
      t3_cam_held         <= ms_cam_held_t2;
      t3_set_ways         <= ms_set_ways_t2;
      t3_same_line        <= same_line_t2;
      t3_same_set         <= same_set_t2;
      t3_race_entry       <= race_entry_t2;
      t3_race_maint       <= race_maint_t2;
      t3_race_any         <= ms_retire_valid;
      t3_race_set         <= race_set_t2;
      t3_race_wb          <= mm_wb_freed;
    end
  end

  always @(posedge clk) begin
    t3_tag   <= tag_merged_t2;
    t3_state <= state_merged_t2;
    t3_oos   <= (t2_oos & ~w_oos_t2) | (w_oos_data & w_oos_t2);
  end

  // T3 sees the row write of its own cycle
  wire [SW-1:0] set_t3 = t3_hdr[SET_LSB+:SW];
  wire w_hits_t3 = w_valid && (w_set == set_t3);
  wire [WAYS-1:0] w_tag_t3 = w_hits_t3 ? w_tag_mask : 16'd0;
  wire [WAYS-1:0] w_state_t3 = w_hits_t3 ? w_state_mask : 16'd0;
  wire [WAYS-1:0] w_oos_t3 = w_hits_t3 ? w_oos_mask : 16'd0;

  always @(*) begin : merge_t3
    integer index;

    for (index = 0; index < WAYS; index = index + 1) begin
      row_tag_t3[index*TAG_DATA_W+:TAG_DATA_W] = w_tag_t3[index] ?
          w_tag_data[index*TAG_DATA_W+:TAG_DATA_W] : t3_tag[index*TAG_DATA_W+:TAG_DATA_W];
      row_state_t3[index*DIR_W+:DIR_W] = w_state_t3[index] ?
          w_state_data[index*DIR_W+:DIR_W] : t3_state[index*DIR_W+:DIR_W];
    end
  end

  assign row_oos_t3 = (t3_oos & ~w_oos_t3) | (w_oos_data & w_oos_t3);
  wire hit_lost_t3 = |(w_tag_t3 & t3_hit_onehot & ~w_holds_t3);
  assign hit_t3              = t3_hit && !hit_lost_t3;
  assign hit_onehot_t3       = hit_lost_t3 ? 16'd0 : t3_hit_onehot;
  assign ecc_stale_t3        = t3_repair_seen || (w_hits_t3 && w_repair);

  // check results without the ways rewritten since the read
  assign tag_err_single_t3   = t3_tag_err_single & ~w_tag_t3;
  assign tag_err_double_t3   = t3_tag_err_double & ~w_tag_t3;
  assign state_err_single_t3 = t3_state_err_single & ~w_state_t3;
  assign state_err_double_t3 = t3_state_err_double & ~w_state_t3;

  // service lookup in T3
  assign t3_svc_valid        = t3_valid && t3_service;
  assign t3_svc_real_line    = t3_svc_kind == SVC_MNT_ADDR;
  assign t3_line             = t3_hdr[YL2_ADDR_W-1:YL2_OFFSET_W];

  // T4
  reg [           61:0] t4_hdr;
  reg                   t4_row_valid;
  reg                   t4_row_repair;
  reg [       WAYS-1:0] t4_tag_mask;
  reg [  TAG_ROW_W-1:0] t4_tag_data;
  reg [       WAYS-1:0] t4_state_mask;
  reg [STATE_ROW_W-1:0] t4_state_data;
  reg [       WAYS-1:0] t4_oos_mask;
  reg                   t4_dreq_valid;
  reg [            2:0] t4_dreq_op;
  reg [            3:0] t4_dreq_way;
  reg [           41:0] t4_dreq_line;
  reg [            4:0] t4_wb_idx;
  reg [            1:0] t4_grant_state;
  reg                   t4_grant_error;
  reg                   t4_gntn_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t4_hdr          <= 62'd0;
      t4_row_valid    <= 1'b0;
      t4_row_repair   <= 1'b0;
      t4_tag_mask     <= 16'd0;
      t4_state_mask   <= 16'd0;
      t4_oos_mask     <= 16'd0;
      t4_dreq_valid   <= 1'b0;
      t4_dreq_op      <= 3'd0;
      t4_dreq_line    <= 42'd0;
      t4_dreq_way     <= 4'd0;
      t4_wb_idx       <= 5'd0;
      t4_grant_state  <= 2'd0;
      t4_grant_error  <= 1'b0;
      t4_gntn_valid   <= 1'b0;
      t4_alloc_valid  <= 1'b0;
      t4_alloc_kind   <= 2'd0;
      t4_alloc_idx    <= 6'd0;
      t4_alloc_way    <= 4'd0;
      t4_merge_valid  <= 1'b0;
      t4_merge_idx    <= 6'd0;
      tp_err_valid    <= 1'b0;
      tp_err_kind     <= 4'd0;
      tp_err_addr     <= 48'd0;
      tp_err_way      <= 4'd0;
      tp_err_syndrome <= 8'd0;
      tp_event        <= 15'd0;
    end else begin
      tp_event        <= event_t3;
      t4_hdr          <= t3_hdr;
      t4_row_valid    <= t3_valid && row_write_t3;
      t4_row_repair   <= row_repair_t3;
      t4_tag_mask     <= row_tag_mask_t3;
      t4_state_mask   <= row_state_mask_t3;
      t4_oos_mask     <= row_oos_mask_t3;
      t4_dreq_valid   <= t3_valid && dreq_valid_t3;
      t4_dreq_op      <= dreq_op_t3;
      t4_dreq_line    <= dreq_line_t3;
      t4_dreq_way     <= dreq_way_t3;
      t4_wb_idx       <= mm_wb_free_idx;
      t4_grant_state  <= grant_state_t3;
      t4_grant_error  <= grant_error_t3;
      t4_gntn_valid   <= t3_valid && gntn_valid_t3;
      t4_alloc_valid  <= tp_alloc_valid_t3;
      t4_alloc_kind   <= tp_alloc_kind_t3;
      t4_alloc_idx    <= ms_alloc_idx;
      t4_alloc_way    <= tp_alloc_way_t3;
      t4_merge_valid  <= tp_merge_valid_t3;
      t4_merge_idx    <= tp_merge_idx_t3;
      tp_err_valid    <= t3_valid && err_valid_t3;
      tp_err_kind     <= err_kind_t3;
      tp_err_addr     <= err_addr_t3;
      tp_err_way      <= err_way_t3;
      tp_err_syndrome <= err_syndrome_t3;
    end
  end

  always @(posedge clk) begin
    t4_tag_data   <= row_tag_data_t3;
    t4_state_data <= row_state_data_t3;
  end

  wire [3:0] t4_source = t4_hdr[YL2_REQ_SRC_LSB+:YL2_SRC_W];
  wire [3:0] t4_opcode = t4_hdr[YL2_REQ_OPC_LSB+:YL2_OPC_W];
  wire [41:0] t4_line = t4_hdr[YL2_ADDR_W-1:YL2_OFFSET_W];
  wire [SW-1:0] t4_set = t4_hdr[SET_LSB+:SW];
  wire [52:0] t4_grant_hdr = {t4_source, t4_grant_error, t4_grant_state, t4_opcode, t4_line};

  // data requests and grants
  assign tp_dreq_valid_t4 = t4_dreq_valid;
  assign tp_dreq_op_t4 = t4_dreq_op;
  assign tp_dreq_line_t4 = t4_dreq_line;
  assign tp_dreq_set_t4 = t4_set;
  assign tp_dreq_way_t4 = t4_dreq_way;
  assign tp_dreq_gnt_hdr_t4 = t4_grant_hdr;
  assign tp_dreq_wb_idx_t4 = t4_wb_idx;
  assign tp_dreq_amo_op_t4 = t4_hdr[YL2_REQ_AMO_LSB+:YL2_AMO_W];
  assign tp_dreq_amo_size_t4 = t4_hdr[YL2_REQ_SIZE64_BIT];
  assign tp_dreq_amo_offset_t4 = t4_hdr[YL2_OFFSET_W-1:0];

  assign bk_gntn_valid = t4_gntn_valid || ms_gntn_valid;
  assign bk_gntn_hdr = t4_gntn_valid ? t4_grant_hdr : ms_gntn_hdr;
  assign tp_gntn_ready = !t4_gntn_valid;

  // An entry's dataless grant that T4 grants have kept off the lane for two
  // cycles gets one T0 bubble, which frees the lane four cycles later.
  localparam [2:0] GNTN_PATIENCE = 3'd2;
  localparam [2:0] GNTN_WAIT_MAX = 3'd7;

  reg [2:0] gntn_wait_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gntn_wait_count <= 3'd0;
    end else if (ms_gntn_valid && t4_gntn_valid) begin
      if (gntn_wait_count != GNTN_WAIT_MAX) gntn_wait_count <= gntn_wait_count + 3'd1;
    end else begin
      gntn_wait_count <= 3'd0;
    end
  end

  assign gntn_bubble = gntn_wait_count == GNTN_PATIENCE;

  assign tp_gnt_issue_valid_t4 = t4_gntn_valid ||
      (t4_dreq_valid && (t4_dreq_op == DREQ_GRANT || t4_dreq_op == DREQ_ATOMIC));
  assign tp_gnt_issue_dest_t4 = t4_source;

  // completion write queue
  wire            wq_out_valid;
  wire [WQ_W-1:0] wq_out;
  wire            wq_pop = wq_out_valid && !t4_row_valid;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     2:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  yl2_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ms_cmp_valid),
      .in_ready(wq_in_ready),
      .in_data({
        ms_cmp_idx,
        ms_cmp_set,
        ms_cmp_way,
        ms_cmp_tag_we,
        ms_cmp_tag_valid,
        ms_cmp_line[YL2_LINE_W-1-:TAG_W],
        ms_cmp_dir
      }),
      .out_valid(wq_out_valid),
      .out_ready(wq_pop),
      .out_data(wq_out),
      .count(wq_count)
  );

  wire [YL2_MSHR_W-1:0] wq_idx = wq_out[WQ_W-1-:YL2_MSHR_W];
  wire [SW-1:0] wq_set = wq_out[DIR_W+TAG_W+2+YL2_WAY_W+:SW];
  wire [YL2_WAY_W-1:0] wq_way = wq_out[DIR_W+TAG_W+2+:YL2_WAY_W];
  wire wq_tag_we = wq_out[DIR_W+TAG_W+1];
  wire wq_tag_valid = wq_out[DIR_W+TAG_W];
  wire [TAG_W-1:0] wq_tag = wq_out[DIR_W+:TAG_W];
  wire [DIR_W-1:0] wq_dir = wq_out[DIR_W-1:0];
  wire [YL2_LINE_W-TAG_W-1:0] unused_cmp_line = ms_cmp_line[YL2_LINE_W-TAG_W-1:0];
  wire [WAYS-1:0] wq_onehot = 16'd1 << wq_way;

  // A completion write that T4 writes have kept waiting stops T0 until the
  // queue is empty, so bubbles reach T4 four cycles later and bound its wait.
  localparam [2:0] WQ_PATIENCE = 3'd4;

  reg [2:0] wq_stall_count;
  reg       wq_urgent_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_stall_count <= 3'd0;
      wq_urgent_q    <= 1'b0;
    end else begin
      if (wq_out_valid && !wq_pop) begin
        if (wq_stall_count != WQ_PATIENCE) wq_stall_count <= wq_stall_count + 3'd1;
      end else begin
        wq_stall_count <= 3'd0;
      end
      if (!wq_out_valid) wq_urgent_q <= 1'b0;
      else if (wq_stall_count == WQ_PATIENCE) wq_urgent_q <= 1'b1;
    end
  end

  assign wq_urgent          = wq_urgent_q;
  assign tp_cmp_ready       = wq_in_ready;
  assign tp_cmp_done_valid  = wq_pop;
  assign tp_cmp_done_idx    = wq_idx;

  // the one row write of the cycle
  assign w_valid            = t4_row_valid || wq_out_valid;
  assign w_set              = t4_row_valid ? t4_set : wq_set;
  assign w_tag_mask         = t4_row_valid ? t4_tag_mask : (wq_tag_we ? wq_onehot : 16'd0);
  assign w_tag_data         = t4_row_valid ? t4_tag_data : {WAYS{wq_tag_valid, wq_tag}};
  assign w_state_mask       = t4_row_valid ? t4_state_mask : wq_onehot;
  assign w_state_data       = t4_row_valid ? t4_state_data : {WAYS{wq_dir}};
  assign w_oos_mask         = t4_row_valid ? t4_oos_mask : 16'd0;
  assign w_oos_data         = {WAYS{1'b1}};
  assign w_repair           = t4_row_valid && t4_row_repair;

  assign tp_dir_wen         = w_valid;
  assign tp_dir_waddr       = w_set;
  assign tp_dir_tag_wmask   = w_tag_mask;
  assign tp_dir_tag_wdata   = w_tag_data;
  assign tp_dir_state_wmask = w_state_mask;
  assign tp_dir_state_wdata = w_state_data;
  assign tp_dir_oos_wmask   = w_oos_mask;
  assign tp_dir_oos_wdata   = w_oos_data;

endmodule
