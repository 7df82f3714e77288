module yl2_tagpipe_sva #(
    parameter SETS = 512
) (
    input        clk,
    input        rst_n,
    input        dir_init_done,
    input        req_start,
    input [61:0] xb_req_hdr,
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
    input [ 8:0] ms_gntd_wait,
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
    input        tp_alloc_gnt_t3,
    input        tp_alloc_gnt_data_t3,
    input        tp_alloc_credit_t3,
    input [ 3:0] tp_alloc_src_t3,
    input        tp_merge_valid_t3,
    input        t3_cam_hit,
    input        t3_cam_mergeable,
    input        t3_cam_held,
    input [ 5:0] t3_cam_idx,
    input        t3_owner,
    input        pick_owner_t0,
    input [61:0] t3_hdr,
    input        t3_evict,
    input        t3_svc_real_line,
    input        tp_alloc_hold_t3,
    input        tp_release_valid_t3,
    input [ 5:0] tp_release_idx_t3,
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
    input [               16*15-1:0] tp_dir_state_wdata,
    input                            t2_valid,
    input [        $clog2(SETS)-1:0] set_t2,
    input [                    15:0] t2_oos,
    input [16*(41-$clog2(SETS))-1:0] tag_fixed_t2,
    input [                    15:0] tag_err_double_t2,
    input [                     1:0] svc_kind_t0,
    input [                     1:0] t3_svc_kind,
    input [        $clog2(SETS)-1:0] tp_alloc_set_t3,
    input                            flush_lock_t3,
    input                            flush_wb_claim,
    input                            mnt_wb_claim,
    input                            tp_wb_poison_t3,
    input                            svc_set_left_valid,
    input                            flush_walking,
    input                            flush_parked,
    input [        $clog2(SETS)-1:0] flush_walk_set,
    input                            scrub_walking,
    input                            scrub_parked,
    input [        $clog2(SETS)-1:0] scrub_walk_set,
    input                            walk_outcome_t3,
    input                            walk_progress_t3,
    input                            inq_enable_t0,
    input [                     1:0] svc_action_t3,
    input [                     1:0] svc_wait_t3,
    input [                     5:0] svc_entry_t3,
    input [                     8:0] block_t0,
    input [                     5:0] pick_slot_t0,
    input [                    51:0] ready_eligible,
    input [                    51:0] slot_owner,
    input [                     5:0] req_slot,
    input                            evict_start,
    input [                     5:0] evict_slot,
    input                            ms_held_valid,
    input [                     5:0] ms_held_idx,
    input [                     5:0] ms_alloc_idx,
    input [                     5:0] t3_slot,
    input                            hit_t3,
    input [                    15:0] hit_onehot_t3,
    input [               16*15-1:0] row_state_t3,
    input [                    15:0] tag_err_single_t3,
    input [                    15:0] tag_err_double_t3,
    input [                    15:0] state_err_single_t3,
    input [                    15:0] state_err_double_t3
);

  localparam SW = $clog2(SETS);
  localparam TAG_DATA_W = 41 - $clog2(SETS);
  localparam [1:0] ACT_PARK = 2'd1;
  localparam [1:0] KIND_UNCACHED = 2'd1;
  localparam [1:0] KIND_MAINT = 2'd3;
  localparam [1:0] SVC_FLUSH = 2'd2;
  localparam [1:0] SVC_SCRUB = 2'd3;

  // walk bounds of the interface specification (Maintenance, Patrol scrub)
  localparam int WALK_SET_BUDGET = 68;
  localparam int WALK_RETRY_BUDGET = 8;

  // array write port
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(t4_row_valid && wq_pop));

  // every request names one of the nine sources
  a_request_source :
  assert property (@(posedge clk) disable iff (!rst_n) req_start |-> xb_req_hdr[61:58] < 4'd9);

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

  // a grant that still needs a data credit was chosen at T0 before its destination was waited on
  logic [8:0] wait_q[3];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q[0] <= '0;
      wait_q[1] <= '0;
      wait_q[2] <= '0;
    end else begin
      wait_q[0] <= ms_gntd_wait;
      wait_q[1] <= wait_q[0];
      wait_q[2] <= wait_q[1];
    end
  end

  a_alloc_not_waited :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_alloc_valid_t3 && (tp_alloc_gnt_t3 || tp_alloc_hold_t3) && tp_alloc_gnt_data_t3 &&
      !tp_alloc_credit_t3 |->
      tp_alloc_src_t3 < 4'd9 && !wait_q[2][tp_alloc_src_t3]);

  a_take_not_waited :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_take_gntd_t0 |-> !ms_gntd_wait[pick_source_t0]);

  genvar dest;
  generate
    for (dest = 0; dest < 9; dest = dest + 1) begin : g_credit
      // a free credit of a waited destination stays until a miss entry takes it
      a_wait_keeps_credit :
      assert property (@(posedge clk) disable iff (!rst_n)
          tp_gntd_avail[dest] && ms_gntd_wait[dest] && !(ms_gntd_take && ms_gntd_dest == dest) |=>
          tp_gntd_avail[dest]);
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

  // A read without allocation and a grant without data cannot take a credit in the miss
  // entries, so they are allocated holding the requester's.
  a_alloc_uncached_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_alloc_valid_t3 && tp_alloc_gnt_t3 && tp_alloc_kind_t3 == KIND_UNCACHED |->
      tp_alloc_gnt_data_t3 && tp_alloc_credit_t3);
  a_alloc_dataless_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_alloc_valid_t3 && tp_alloc_gnt_t3 && !tp_alloc_gnt_data_t3 |-> tp_alloc_credit_t3);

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

  // A held entry is released only by its own requester's replay: the slot that parked on its own
  // allocation, a WriteUncached or Atomic, or the address lookup of the maintenance operation for
  // the maintenance entry. The release names the entry the lookup met at T2.
  wire [3:0] t3_opcode = t3_hdr[51:48];
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_release_valid_t3 |-> t3_valid && t3_cam_hit && t3_cam_held && tp_release_idx_t3 == t3_cam_idx);
  a_release_own_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_release_valid_t3 && !t3_service |-> t3_owner && !t3_evict && tp_release_idx_t3 != 6'd32 &&
      (t3_opcode == 4'd6 || t3_opcode == 4'd7));
  // the requester replays only while its entry holds the line, and takes no credit at T0
  a_owner_meets_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      t3_valid && t3_owner |-> !t3_service && !t3_evict && t3_cam_hit && (t3_opcode == 4'd6 || t3_opcode == 4'd7));
  a_owner_no_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid_t0 && pick_owner_t0 |-> !pick_take_gntd_t0 && !pick_take_gntn_t0);
  a_release_own_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_release_valid_t3 && t3_service |-> t3_svc_real_line && tp_release_idx_t3 == 6'd32);
  a_release_no_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_release_valid_t3 |-> !tp_alloc_valid_t3 && !tp_merge_valid_t3);

  // only a requester performed by its own replay holds its entry
  a_hold_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_alloc_valid_t3 && tp_alloc_hold_t3 |-> !tp_alloc_gnt_t3 && tp_alloc_kind_t3 != KIND_UNCACHED &&
      (tp_alloc_kind_t3 == KIND_MAINT ? t3_service : (t3_opcode == 4'd6 || t3_opcode == 4'd7)));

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
  // writes. A state-only write is checked against a copy of the tag valid bits.
  // The copy takes every tag write, and every row that a lookup reads refreshes
  // the ways not written since the read, so bits flipped through the test back
  // door are followed from the next read of their row. A way whose tag word
  // reads as uncorrectable is not checked until its tag is written again.
  logic [15:0] valid_copy[SETS];
  logic [15:0] valid_known[SETS];
  logic [1:0] hist_wen;
  logic [SW-1:0] hist_set[2];
  logic [15:0] hist_mask[2];
  logic [15:0] read_valid;
  logic [15:0] read_fresh;

  always_comb begin
    for (int w = 0; w < 16; w++) read_valid[w] = tag_fixed_t2[w*TAG_DATA_W+TAG_DATA_W-1];
    read_fresh = ~t2_oos;
    for (int h = 0; h < 2; h++) if (hist_wen[h] && hist_set[h] == set_t2) read_fresh &= ~hist_mask[h];
    if (tp_dir_wen && tp_dir_waddr == set_t2) read_fresh &= ~tp_dir_tag_wmask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int row = 0; row < SETS; row++) begin
        valid_copy[row]  <= 16'd0;
        valid_known[row] <= 16'hffff;
      end
      hist_wen <= 2'b00;
      hist_set[0] <= '0;
      hist_set[1] <= '0;
      hist_mask[0] <= '0;
      hist_mask[1] <= '0;
    end else begin
      hist_wen <= {hist_wen[0], dir_init_done && tp_dir_wen};
      hist_set[1] <= hist_set[0];
      hist_mask[1] <= hist_mask[0];
      hist_set[0] <= tp_dir_waddr;
      hist_mask[0] <= tp_dir_tag_wmask;
      if (dir_init_done && t2_valid) begin
        for (int w = 0; w < 16; w++) begin
          if (read_fresh[w]) begin
            valid_copy[set_t2][w]  <= read_valid[w];
            valid_known[set_t2][w] <= !tag_err_double_t2[w];
          end
        end
      end
      if (dir_init_done && tp_dir_wen) begin
        for (int w = 0; w < 16; w++) begin
          if (tp_dir_tag_wmask[w]) begin
            valid_copy[tp_dir_waddr][w]  <= tp_dir_tag_wdata[w*TAG_DATA_W+TAG_DATA_W-1];
            valid_known[tp_dir_waddr][w] <= 1'b1;
          end
        end
      end
    end
  end

  generate
    for (way = 0; way < 16; way = way + 1) begin : g_array_inclusion
      wire [14:0] state = tp_dir_state_wdata[way*15+:15];
      wire live = (state[10:3] != 8'd0) || state[14] || state[2];
      wire tag_valid = tp_dir_tag_wmask[way] ? tp_dir_tag_wdata[way*TAG_DATA_W+TAG_DATA_W-1] :
          (valid_copy[tp_dir_waddr][way] || !valid_known[tp_dir_waddr][way]);
      a_live_write_needs_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
          dir_init_done && tp_dir_wen && tp_dir_state_wmask[way] && live |-> tag_valid);
    end
  endgenerate

  // walks take T0 ahead of the queue after one cycle
  wire walk_wants_t0 = svc_valid_t0 && (svc_kind_t0 == SVC_FLUSH || svc_kind_t0 == SVC_SCRUB);
  a_walk_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      not ((walk_wants_t0 && pick_enable_t0 && !svc_pick_t0) [*2]));

  // no request takes an entry in the set of the flush walk
  a_flush_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_alloc_valid_t3 && tp_alloc_kind_t3 != KIND_MAINT && flush_walking |->
      tp_alloc_set_t3 != flush_walk_set);
  a_flush_lock_park :
  assert property (@(posedge clk) disable iff (!rst_n)
      t3_valid && !t3_service && flush_lock_t3 |-> !tp_alloc_valid_t3 ||
      tp_alloc_kind_t3 == KIND_MAINT);

  // no request takes the writeback entry the walk waits for
  a_flush_wb_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wb_alloc_t3 && !t3_service && flush_wb_claim |->
      tp_alloc_valid_t3 && tp_alloc_kind_t3 == KIND_MAINT);

  // under the maintenance claim only maintenance and the lost-state action take one
  a_mnt_wb_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_wb_alloc_t3 && mnt_wb_claim |-> tp_wb_poison_t3 || (t3_service && !t3_svc_kind[1]));

  wire claim_wants_t0 = svc_valid_t0 && !svc_kind_t0[1] && mnt_wb_claim;
  a_mnt_claim_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      not ((claim_wants_t0 && pick_enable_t0 && !svc_pick_t0) [*2]));

  // Per-set bounds of the walks, in cycles in which T0 may issue, with more
  // for every walk lookup that neither handles a way nor ends the set. The
  // cycles in which a walk is parked are not counted.
  int flush_budget;
  int scrub_budget;
  logic [SW-1:0] flush_budget_set;
  logic flush_budget_on;
  logic [SW-1:0] scrub_budget_set;
  logic scrub_budget_on;
  wire walk_retry_t3 = walk_outcome_t3 && !walk_progress_t3;
  wire flush_retry_t3 = walk_retry_t3 && t3_svc_kind == SVC_FLUSH;
  wire scrub_retry_t3 = walk_retry_t3 && t3_svc_kind == SVC_SCRUB;
  // the walk bounds do not hold while maintenance waits for its lookups, so those cycles are not counted
  wire maint_wants_t0 = svc_valid_t0 && !svc_kind_t0[1];
  wire walk_cycle_t0 = pick_enable_t0 && !maint_wants_t0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_budget     <= WALK_SET_BUDGET;
      flush_budget_set <= '0;
      flush_budget_on  <= 1'b0;
      scrub_budget     <= WALK_SET_BUDGET;
      scrub_budget_set <= '0;
      scrub_budget_on  <= 1'b0;
    end else begin
      flush_budget_on  <= flush_walking;
      flush_budget_set <= flush_walk_set;
      if (!flush_walking || !flush_budget_on || flush_walk_set != flush_budget_set) begin
        flush_budget <= WALK_SET_BUDGET - int'(walk_cycle_t0 && !flush_parked);
      end else begin
        flush_budget <= flush_budget - int'(walk_cycle_t0 && !flush_parked) +
            (flush_retry_t3 ? WALK_RETRY_BUDGET : 0);
      end
      scrub_budget_on  <= scrub_walking;
      scrub_budget_set <= scrub_walk_set;
      if (!scrub_walking || !scrub_budget_on || scrub_walk_set != scrub_budget_set) begin
        scrub_budget <= WALK_SET_BUDGET - int'(walk_cycle_t0 && !scrub_parked);
      end else begin
        scrub_budget <= scrub_budget - int'(walk_cycle_t0 && !scrub_parked) +
            (scrub_retry_t3 ? WALK_RETRY_BUDGET : 0);
      end
    end
  end

  a_flush_set_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flush_walking |-> flush_budget >= 0);
  a_scrub_set_bound :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_walking |-> scrub_budget >= 0);

  // arrival order of the input slots, an eviction after a request of the same cycle
  longint arrival_cycle;
  longint arrival[52];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_cycle <= 0;
      for (int slot = 0; slot < 52; slot++) arrival[slot] <= 0;
    end else begin
      arrival_cycle <= arrival_cycle + 1;
      if (req_start && req_slot < 6'd52) arrival[req_slot] <= 2 * arrival_cycle;
      if (evict_start && evict_slot < 6'd52) arrival[evict_slot] <= 2 * arrival_cycle + 1;
    end
  end

  // woken requesters of held entries go first at T0, oldest first
  logic owner_ready;
  logic owner_older_ready;

  always_comb begin
    owner_ready = (ready_eligible & slot_owner) != 52'd0;
    owner_older_ready = 1'b0;
    for (int slot = 0; slot < 52; slot++) begin
      if (ready_eligible[slot] && slot_owner[slot] && pick_slot_t0 < 6'd52 &&
          arrival[slot] < arrival[pick_slot_t0]) begin
        owner_older_ready = 1'b1;
      end
    end
  end

  a_owner_first :
  assert property (@(posedge clk) disable iff (!rst_n) inq_valid_t0 && owner_ready |-> pick_owner_t0);
  a_owner_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      inq_valid_t0 && pick_owner_t0 |-> !owner_older_ready);

  // The release decision is proved on the assumption that a held line has no L1 holder when
  // its requester replays. A state word that reads as uncorrectable says nothing, so it is left out.
  logic [14:0] hit_dir_t3;

  always_comb begin
    hit_dir_t3 = 15'd0;
    for (int w = 0; w < 16; w++) if (hit_onehot_t3[w]) hit_dir_t3 |= row_state_t3[w*15+:15];
  end

  a_held_no_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
      t3_valid && t3_owner && !t3_service && t3_cam_hit && t3_cam_held && hit_t3 &&
      (hit_onehot_t3 & state_err_double_t3) == 16'd0 |->
      hit_dir_t3[10:3] == 8'd0 && !hit_dir_t3[14]);

  // the clean's second lookup on the held maintenance entry is decided, and parks only on it or
  // for a writeback entry, which the release decision proof assumes
  wire held_clean_t3 = t3_valid && t3_service && t3_svc_real_line && t3_cam_hit && t3_cam_held &&
      t3_cam_idx == 6'd32;

  a_clean_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_clean_t3 |-> svc_action_t3 == 2'd0 || svc_action_t3 == ACT_PARK);
  a_clean_park_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_clean_t3 && svc_action_t3 == ACT_PARK |-> svc_wait_t3 == 2'd0 || svc_wait_t3 == 2'd3);
  a_clean_park_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_clean_t3 && svc_action_t3 == ACT_PARK && svc_wait_t3 == 2'd0 |-> svc_entry_t3 == 6'd32);

  // A requester's lookup repeated after a tag or state error lets every younger requester wait
  // one cycle more, so it extends the release bound of every held entry.
  localparam int HELD_PICK_BOUND = 36;
  wire [15:0] err_ways_t3 = tag_err_single_t3 | tag_err_double_t3 | state_err_single_t3 |
      state_err_double_t3;
  wire owner_repeat_t3 = t3_valid && t3_owner && !t3_service && !tp_release_valid_t3 &&
      err_ways_t3 != 16'd0;

  // Release bound per miss entry, counted from the cycle after the held pulse in the cycles in
  // which T0 offers its lookup to the queue and the requester's source is not blocked. The
  // cycles between a pick of the requester and its T3 are left out, because the slot cannot be
  // chosen again before its outcome.
  genvar entry;
  generate
    for (entry = 0; entry < 32; entry = entry + 1) begin : g_held
      logic       hold_q;
      logic       waiting_q;
      logic [5:0] slot_q;
      logic [3:0] source_q;
      logic [2:0] flight_q;
      int         counted_q;
      int         repeats_q;

      wire allocated = tp_alloc_valid_t3 && tp_alloc_hold_t3 && tp_alloc_kind_t3 != KIND_MAINT &&
          ms_alloc_idx == entry;
      wire held = ms_held_valid && ms_held_idx == entry;
      wire released = tp_release_valid_t3 && tp_release_idx_t3 == entry;
      wire picked = waiting_q && inq_valid_t0 && pick_slot_t0 == slot_q;
      // After an uncorrectable tag or state word in its set the repeated requester may park on the
      // maintenance entry or for a writeback entry, and those cycles are not counted.
      logic       parked_q;
      wire counted = waiting_q && flight_q == 3'd0 && !parked_q && inq_enable_t0 &&
          !block_t0[source_q];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_q    <= 1'b0;
          waiting_q <= 1'b0;
          slot_q    <= '0;
          source_q  <= '0;
          flight_q  <= '0;
          parked_q  <= 1'b0;
          counted_q <= 0;
          repeats_q <= 0;
        end else begin
          if (waiting_q && flight_q[2] && !released && done_action_t3 == ACT_PARK) begin
            parked_q <= 1'b1;
          end else if (ready_eligible[slot_q]) begin
            parked_q <= 1'b0;
          end
          if (allocated) begin
            hold_q   <= 1'b1;
            slot_q   <= t3_slot;
            source_q <= tp_alloc_src_t3;
          end
          if (held) begin
            waiting_q <= 1'b1;
            flight_q  <= '0;
            counted_q <= 0;
            repeats_q <= 0;
          end else if (waiting_q) begin
            flight_q  <= {flight_q[1:0], picked};
            counted_q <= counted_q + int'(counted);
            repeats_q <= repeats_q + int'(owner_repeat_t3);
          end
          if (released) begin
            hold_q    <= 1'b0;
            waiting_q <= 1'b0;
            flight_q  <= '0;
          end
        end
      end

      a_held_after_hold :
      assert property (@(posedge clk) disable iff (!rst_n) held |-> hold_q && !waiting_q);
      a_held_pick_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          counted && !picked |-> counted_q + 1 < HELD_PICK_BOUND + repeats_q);
      a_held_release_t3 :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting_q && flight_q[2] |-> t3_valid && t3_owner && !t3_service && t3_slot == slot_q &&
          (released || (!tp_release_valid_t3 && err_ways_t3 != 16'd0)));
      a_held_park_uncorrectable :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting_q && flight_q[2] && !released && done_action_t3 == ACT_PARK |->
          (tag_err_double_t3 | state_err_double_t3) != 16'd0);
      a_held_release_picked :
      assert property (@(posedge clk) disable iff (!rst_n) released |-> waiting_q && flight_q[2]);
    end
  endgenerate

endmodule

// the registers and queue of the lookup stages sit in u_stage
bind yl2_tagpipe yl2_tagpipe_sva #(
    .SETS(SETS)
) u_tagpipe_sva (
    .*,
    .req_start        (u_inq.req_start),
    .pick_enable_t0   (u_stage.pick_enable_t0),
    .pick_valid_t0    (u_stage.pick_valid_t0),
    .pick_source_t0   (u_stage.pick_source_t0),
    .gntd_count       (u_stage.gntd_count),
    .gntn_count       (u_stage.gntn_count),
    .wq_in_ready      (u_stage.wq_in_ready),
    .wq_pop           (u_stage.wq_pop),
    .wq_count         (u_stage.wq_count),
    .t4_row_valid     (u_stage.t4_row_valid),
    .t1_service       (u_stage.t1_service),
    .t1_took_gntd     (u_stage.t1_took_gntd),
    .t1_took_gntn     (u_stage.t1_took_gntn),
    .t2_valid         (u_stage.t2_valid),
    .set_t2           (u_stage.set_t2),
    .t2_oos           (u_stage.t2_oos),
    .tag_fixed_t2     (u_stage.tag_fixed_t2),
    .tag_err_double_t2(u_stage.tag_err_double_t2),
    .t3_cam_idx       (u_stage.t3_cam_idx),
    .t3_owner         (u_stage.t3_owner),
    .pick_owner_t0    (u_inq.pick_owner_t0),
    .ready_eligible   (u_inq.ready_eligible),
    .slot_owner       (u_inq.u_slot.owner),
    .req_slot         (u_inq.req_slot),
    .evict_start      (u_inq.evict_start),
    .evict_slot       (u_inq.evict_slot)
);
