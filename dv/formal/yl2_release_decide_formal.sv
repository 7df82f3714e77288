module yl2_release_decide_formal #(
    parameter SETS = 512
) (
    input clk,

    // lookup in T3
    input        t3_valid,
    input [61:0] t3_hdr,
    input        t3_evict,
    input        t3_ecc_replayed,
    input        t3_owner,
    input        t3_took_gntd,
    input        t3_took_gntn,
    input        t3_service,
    input        t3_svc_real_line,

    // service unit decision
    input [ 1:0] svc_action_t3,
    input [ 1:0] svc_wait_t3,
    input [ 5:0] svc_entry_t3,
    input        svc_acted_t3,
    input        svc_alloc_t3,
    input [ 3:0] svc_way_t3,
    input [41:0] svc_line_t3,
    input [14:0] svc_dir_t3,
    input        svc_keep_t3,
    input [ 7:0] svc_targets_t3,
    input        svc_snoop_t3,
    input        svc_wb_t3,
    input        svc_wb_array_t3,
    input        svc_wb_wait_t3,
    input        svc_dreq_t3,
    input [ 2:0] svc_dreq_op_t3,
    input [15:0] svc_drop_t3,
    input [15:0] svc_clean_t3,

    // row and check results
    input [16*(41-$clog2(SETS))-1:0] row_tag,
    input [               16*15-1:0] row_state,
    input [                    15:0] row_oos,
    input                            t3_hit,
    input [                    15:0] t3_hit_onehot,
    input [                     3:0] t3_hit_way,
    input [                    15:0] tag_err_single,
    input [                    15:0] tag_err_double,
    input [                    15:0] state_err_single,
    input [                    15:0] state_err_double,
    input [                     3:0] t3_err_way,
    input [                     7:0] t3_err_syndrome,
    input                            ecc_stale,

    // entries and the lookup in T4
    input        t3_cam_hit,
    input [ 5:0] t3_cam_idx,
    input        t3_cam_victim,
    input        t3_cam_mergeable,
    input        t3_cam_adopt,
    input        t3_cam_held,
    input [15:0] t3_set_ways,
    input        t3_same_line,
    input        t3_same_set,
    input        t4_alloc_valid,
    input [ 1:0] t4_alloc_kind,
    input [ 5:0] t4_alloc_idx,
    input [ 3:0] t4_alloc_way,
    input        t4_merge_valid,
    input [ 5:0] t4_merge_idx,

    // events, resources and claims
    input                    t3_race_entry,
    input                    t3_race_maint,
    input                    t3_race_any,
    input                    t3_race_set,
    input                    t3_race_wb,
    input                    ms_retire_valid,
    input [             5:0] ms_retire_idx,
    input [$clog2(SETS)-1:0] ms_retire_set,
    input                    ms_held_valid,
    input [             5:0] ms_held_idx,
    input                    mm_wb_freed,
    input [             5:0] ms_free_count,
    input                    ms_maint_free,
    input [             5:0] ms_alloc_idx,
    input                    mm_wb_avail,
    input [             4:0] mm_wb_free_idx,
    input [            17:0] cfg_class_of_src,
    input [            63:0] cfg_way_mask,
    input                    t3_flush_lock,
    input                    flush_wb_claim,
    input                    mnt_wb_claim
);

  localparam [1:0] ACT_FREE = 2'd0;
  localparam [1:0] ACT_PARK = 2'd1;
  localparam [1:0] WAIT_ENTRY = 2'd0;
  localparam [1:0] WAIT_WB = 2'd3;
  localparam [5:0] MAINT_ENTRY = 6'd32;

  wire        tp_release_valid_t3;
  wire [ 5:0] tp_release_idx_t3;
  wire [15:0] reserved_t3;

  yl2_tagpipe_dec #(
      .SETS(SETS)
  ) u_dec (
      .*,
      .svc_applied_t3         (),
      .tp_alloc_valid_t3      (),
      .tp_alloc_kind_t3       (),
      .tp_alloc_line_t3       (),
      .tp_alloc_set_t3        (),
      .tp_alloc_way_t3        (),
      .tp_alloc_src_t3        (),
      .tp_alloc_opcode_t3     (),
      .tp_alloc_gnt_state_t3  (),
      .tp_alloc_gnt_data_t3   (),
      .tp_alloc_gnt_t3        (),
      .tp_alloc_credit_t3     (),
      .tp_alloc_dir_t3        (),
      .tp_alloc_snp_targets_t3(),
      .tp_alloc_snp_opcode_t3 (),
      .tp_alloc_victim_t3     (),
      .tp_alloc_victim_line_t3(),
      .tp_alloc_victim_dir_t3 (),
      .tp_alloc_wb_t3         (),
      .tp_alloc_wb_idx_t3     (),
      .tp_alloc_hold_t3       (),
      .tp_merge_valid_t3      (),
      .tp_merge_idx_t3        (),
      .tp_merge_adopt_t3      (),
      .tp_wb_alloc_t3         (),
      .tp_wb_line_t3          (),
      .tp_wb_array_t3         (),
      .tp_wb_wait_t3          (),
      .tp_wb_poison_t3        (),
      .done_action_t3         (),
      .done_wait_t3           (),
      .done_entry_t3          (),
      .done_ecc_t3            (),
      .done_owner_t3          (),
      .return_gntd_t3         (),
      .return_gntn_t3         (),
      .row_write_t3           (),
      .row_repair_t3          (),
      .row_tag_mask_t3        (),
      .row_tag_data_t3        (),
      .row_state_mask_t3      (),
      .row_state_data_t3      (),
      .row_oos_mask_t3        (),
      .dreq_valid_t3          (),
      .dreq_op_t3             (),
      .dreq_way_t3            (),
      .dreq_line_t3           (),
      .grant_state_t3         (),
      .grant_error_t3         (),
      .gntn_valid_t3          (),
      .err_valid_t3           (),
      .err_kind_t3            (),
      .err_addr_t3            (),
      .err_way_t3             (),
      .err_syndrome_t3        (),
      .event_t3               (),
      .held_idx_t3            (),
      .maint_free_t3          (),
      .line_held_t3           (),
      .acted_t3               ()
  );

  // requester's replay of a held entry, and the clean's second lookup on the held maintenance entry
  wire meets_held = t3_valid && t3_cam_hit && t3_cam_held;
  wire own_request = meets_held && t3_owner && !t3_service && !t3_evict;
  wire own_clean = meets_held && t3_service && t3_svc_real_line && t3_cam_idx == MAINT_ENTRY;

  // The lookup is repeated when the row shows an error behind an older repair,
  // on its first pass, or one that is uncorrectable. A lost state word of a way
  // that an entry reserves is no error of the row, because the entry rewrites it.
  wire [15:0] reserved_lost = state_err_double & ~tag_err_double & reserved_t3;
  wire [15:0] state_lost = state_err_double & ~reserved_lost;
  wire row_error = (tag_err_single | tag_err_double | state_err_single | state_lost) != 16'd0;
  wire row_fatal = (tag_err_double | state_lost) != 16'd0;
  wire ecc_repeat = t3_valid && row_error && (ecc_stale || !t3_ecc_replayed || row_fatal);

  wire released = tp_release_valid_t3 && tp_release_idx_t3 == t3_cam_idx;
  wire clean_waits_wb = svc_action_t3 == ACT_PARK && svc_wait_t3 == WAIT_WB;

  // the service unit's decision for the held clean
  always @(*) begin
    if (own_clean) begin
      clean_decided : assume (svc_action_t3 == ACT_FREE || svc_action_t3 == ACT_PARK);
      clean_park_kind : assume (svc_action_t3 != ACT_PARK || svc_wait_t3 == WAIT_ENTRY ||
                                svc_wait_t3 == WAIT_WB);
      clean_park_entry : assume (svc_action_t3 != ACT_PARK || svc_wait_t3 != WAIT_ENTRY ||
                                 svc_entry_t3 == MAINT_ENTRY);
    end
  end

  always @(*) begin
    request_releases : assert (!own_request || ecc_repeat || released);
    clean_releases : assert (!own_clean || ecc_repeat || clean_waits_wb || released);
  end

endmodule
