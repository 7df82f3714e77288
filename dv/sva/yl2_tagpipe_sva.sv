module yl2_tagpipe_sva #(
    parameter SETS = 512
) (
    input        clk,
    input        rst_n,
    input        dir_init_done,
    input        dt_hold,
    input        wq_in_ready,
    input        wq_pop,
    input [ 2:0] wq_count,
    input        t4_row_valid,
    input        pick_valid_t0,
    input        pick_take_gntd_t0,
    input        pick_take_gntn_t0,
    input [ 3:0] pick_source_t0,
    input [ 8:0] gntd_ok_t0,
    input [ 8:0] gntn_ok_t0,
    input [ 8:0] tp_gntd_avail,
    input        ms_gntd_take,
    input [ 3:0] ms_gntd_dest,
    input [ 8:0] xb_gntd_credit,
    input [ 8:0] xb_gntn_credit,
    input [ 2:0] gntd_count           [0:8],
    input [ 2:0] gntn_count           [0:8],
    input        ms_cmp_valid,
    input        tp_cmp_ready,
    input [ 5:0] ms_cmp_idx,
    input [ 3:0] ms_cmp_way,
    input [14:0] ms_cmp_dir,
    input        ms_gntn_valid,
    input        tp_gntn_ready,
    input [52:0] ms_gntn_hdr,
    input        t3_valid,
    input        line_held_t3,
    input        acted_t3,
    input [ 1:0] done_action_t3,
    input        tp_alloc_valid_t3,
    input [ 1:0] tp_alloc_kind_t3,
    input        tp_merge_valid_t3,
    input        t3_cam_hit,
    input        t3_cam_mergeable,
    input [ 5:0] ms_free_count,
    input        ms_maint_free,
    input        tp_wb_alloc_t3,
    input        mm_wb_avail,
    input        dreq_valid_t3,
    input [ 2:0] dreq_op_t3,
    input        gntn_valid_t3,
    input        tp_dreq_valid_t4,
    input [ 2:0] tp_dreq_op_t4,
    input        tp_gnt_issue_valid_t4,
    input        bk_gntn_valid,
    input        pick_enable_t0,
    input        inq_valid_t0,
    input        svc_valid_t0,
    input        svc_force_t0,
    input        svc_pick_t0,
    input        t1_service,
    input        t1_took_gntd,
    input        t1_took_gntn,
    input        t3_service,
    input        done_valid_t3,
    input [16*(41-$clog2(SETS))-1:0] row_tag_t3,
    input [16*(41-$clog2(SETS))-1:0] row_tag_data_t3,
    input [                    15:0] row_tag_mask_t3,
    input [               16*15-1:0] row_state_data_t3,
    input [                    15:0] row_state_mask_t3,
    input                            tp_dir_wen,
    input [        $clog2(SETS)-1:0] tp_dir_waddr,
    input [                    15:0] tp_dir_tag_wmask,
    input [16*(41-$clog2(SETS))-1:0] tp_dir_tag_wdata,
    input [                    15:0] tp_dir_state_wmask,
    input [               16*15-1:0] tp_dir_state_wdata
);

  localparam TAG_DATA_W = 41 - $clog2(SETS);
  localparam [1:0] ACT_PARK = 2'd1;
  localparam [1:0] KIND_MAINT = 2'd3;

  // array write port
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(t4_row_valid && wq_pop));

  // T0 holds
  a_hold_init :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_t0 |-> dir_init_done);
  a_hold_data :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_t0 |-> !dt_hold);
  a_hold_queue :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_t0 |-> wq_in_ready);

  // grant credits
  a_take_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_take_gntd_t0 |-> gntd_ok_t0[pick_source_t0]);
  a_take_dataless :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_take_gntn_t0 |-> gntn_ok_t0[pick_source_t0]);
  a_mshr_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_gntd_take |-> ms_gntd_dest < 9 && tp_gntd_avail[ms_gntd_dest]);

  genvar dest;
  generate
    for (dest = 0; dest < 9; dest = dest + 1) begin : g_credit
      a_data_bound :
      assert property (@(posedge clk) disable iff (!rst_n) gntd_count[dest] <= 3'd4);
      a_dataless_bound :
      assert property (@(posedge clk) disable iff (!rst_n) gntn_count[dest] <= 3'd4);
      a_data_return :
      assert property (@(posedge clk) disable iff (!rst_n)
          xb_gntd_credit[dest] |-> gntd_count[dest] < 3'd4 || ms_gntd_take ||
          pick_take_gntd_t0);
      a_dataless_return :
      assert property (@(posedge clk) disable iff (!rst_n)
          xb_gntn_credit[dest] |-> gntn_count[dest] < 3'd4 || pick_take_gntn_t0);
    end
  endgenerate

  // completion queue and entry grant handshakes
  a_cmp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_cmp_valid && !tp_cmp_ready |=> ms_cmp_valid && $stable(
      {ms_cmp_idx, ms_cmp_way, ms_cmp_dir}
  ));
  a_gntn_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_gntn_valid && !tp_gntn_ready |=> ms_gntn_valid && $stable(
      ms_gntn_hdr
  ));
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count <= 3'd4);
  a_queue_full :
  assert property (@(posedge clk) disable iff (!rst_n) (wq_count == 3'd4) == !wq_in_ready);

  // one decision per lookup
  a_no_action_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !t3_valid |-> !tp_alloc_valid_t3 && !tp_merge_valid_t3 && !tp_wb_alloc_t3);
  a_alloc_or_merge :
  assert property (@(posedge clk) disable iff (!rst_n) !(tp_alloc_valid_t3 && tp_merge_valid_t3));
  a_action_code :
  assert property (@(posedge clk) disable iff (!rst_n) t3_valid |-> done_action_t3 != 2'd3);
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(gntn_valid_t3 && dreq_valid_t3 && (dreq_op_t3 == 3'd0 || dreq_op_t3 == 3'd3)));
  a_park_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      t3_valid && done_action_t3 == ACT_PARK |-> !gntn_valid_t3 &&
      !(dreq_valid_t3 && (dreq_op_t3 == 3'd0 || dreq_op_t3 == 3'd3)));

  // no lookup acts on a line an entry holds
  a_held_line :
  assert property (@(posedge clk) disable iff (!rst_n) line_held_t3 |-> !acted_t3);

  // resources
  a_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_alloc_valid_t3 && tp_alloc_kind_t3 != KIND_MAINT |-> ms_free_count != 6'd0);
  a_maint_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_alloc_valid_t3 && tp_alloc_kind_t3 == KIND_MAINT |-> ms_maint_free);
  a_wb_free :
  assert property (@(posedge clk) disable iff (!rst_n) tp_wb_alloc_t3 |-> mm_wb_avail);
  a_merge_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_merge_valid_t3 |-> t3_cam_hit && t3_cam_mergeable);

  // grant issue count matches the grants leaving T4
  a_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_dreq_valid_t4 && (tp_dreq_op_t4 == 3'd0 || tp_dreq_op_t4 == 3'd3) |->
      tp_gnt_issue_valid_t4);
  a_issue_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_gnt_issue_valid_t4 |-> bk_gntn_valid || tp_dreq_valid_t4);

  // maintenance, flush and scrub lookups
  a_svc_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(svc_pick_t0 && inq_valid_t0));
  a_svc_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
      svc_force_t0 && pick_enable_t0 |-> svc_pick_t0);
  a_svc_sixteen :
  assert property (@(posedge clk) disable iff (!rst_n)
      not ((svc_valid_t0 && pick_enable_t0 && !svc_pick_t0) [*16]));
  a_svc_no_credit :
  assert property (@(posedge clk) disable iff (!rst_n) t1_service |-> !t1_took_gntd && !t1_took_gntn);
  a_svc_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid_t3 |-> !t3_service);
  a_svc_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      t3_valid && t3_service |-> !gntn_valid_t3 &&
      !(dreq_valid_t3 && (dreq_op_t3 == 3'd0 || dreq_op_t3 == 3'd3)));

  // a state word that is dirty or names L1 holders is only written beside a valid tag
  genvar way;
  generate
    for (way = 0; way < 16; way = way + 1) begin : g_inclusion
      wire [14:0] state = row_state_data_t3[way*15+:15];
      wire live = (state[10:3] != 8'd0) || state[14] || state[2];
      wire tag_valid = row_tag_mask_t3[way] ? row_tag_data_t3[way*TAG_DATA_W+TAG_DATA_W-1] :
          row_tag_t3[way*TAG_DATA_W+TAG_DATA_W-1];
      a_live_needs_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
          t3_valid && row_state_mask_t3[way] && live |-> tag_valid);
    end
  endgenerate

  // The same rule at the array write port, which also carries the completion
  // writes. A state-only write is checked against a copy of every tag valid bit
  // written since the initialization walk cleared them.
  logic [15:0] valid_copy[SETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int row = 0; row < SETS; row++) valid_copy[row] <= 16'd0;
    end else if (dir_init_done && tp_dir_wen) begin
      for (int w = 0; w < 16; w++) begin
        if (tp_dir_tag_wmask[w])
          valid_copy[tp_dir_waddr][w] <= tp_dir_tag_wdata[w*TAG_DATA_W+TAG_DATA_W-1];
      end
    end
  end

  generate
    for (way = 0; way < 16; way = way + 1) begin : g_array_inclusion
      wire [14:0] state = tp_dir_state_wdata[way*15+:15];
      wire live = (state[10:3] != 8'd0) || state[14] || state[2];
      wire tag_valid = tp_dir_tag_wmask[way] ? tp_dir_tag_wdata[way*TAG_DATA_W+TAG_DATA_W-1] :
          valid_copy[tp_dir_waddr][way];
      a_live_write_needs_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
          dir_init_done && tp_dir_wen && tp_dir_state_wmask[way] && live |-> tag_valid);
    end
  endgenerate

endmodule

bind yl2_tagpipe yl2_tagpipe_sva #(.SETS(SETS)) u_tagpipe_sva (.*);
