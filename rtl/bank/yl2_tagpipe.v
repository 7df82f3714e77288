module yl2_tagpipe #(
    parameter SETS    = 512,
    parameter BANK    = 0,
    parameter PART_EN = 1,
    parameter AMO_EN  = 1
) (
    input clk,
    input rst_n,

    // request and eviction lanes
    input         xb_req_valid,
    input [ 61:0] xb_req_hdr,
    input [255:0] xb_req_data,
    input [ 31:0] xb_req_mask,
    input         xb_req_poison,
    input         xb_req_last,
    input         xb_evict_valid,
    input [ 61:0] xb_evict_hdr,
    input [255:0] xb_evict_data,
    input         xb_evict_poison,
    input         xb_evict_last,

    output [8:0] bk_req_credit,
    output [7:0] bk_evict_credit,
    input  [8:0] xb_gntd_credit,
    input  [8:0] xb_gntn_credit,

    output        bk_gntn_valid,
    output [52:0] bk_gntn_hdr,

    input [17:0] cfg_class_of_src,
    input [63:0] cfg_way_mask,

    output        tp_err_valid,
    output [ 3:0] tp_err_kind,
    output [47:0] tp_err_addr,
    output [ 3:0] tp_err_way,
    output [ 7:0] tp_err_syndrome,
    output [14:0] tp_event,

    // maintenance, flush and scrub
    input                     cs_mnt_valid,
    output                    bk_mnt_ready,
    input  [             2:0] cs_mnt_op,
    input                     cs_mnt_by_way,
    input  [            47:0] cs_mnt_addr,
    input  [$clog2(SETS)-1:0] cs_mnt_set,
    input  [             3:0] cs_mnt_way,
    output                    bk_mnt_done,
    input                     cs_flush_start,
    output                    bk_flush_done,
    input                     cs_scrub_tick,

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
    input                             dir_init_done,

    // miss entries
    output [            41:0] tp_cam_line_t2,
    output [$clog2(SETS)-1:0] tp_cam_set_t2,
    input                     ms_cam_hit_t2,
    input  [             5:0] ms_cam_idx_t2,
    input                     ms_cam_victim_t2,
    input                     ms_cam_mergeable_t2,
    input                     ms_cam_adopt_t2,
    input                     ms_cam_held_t2,
    input  [            15:0] ms_set_ways_t2,
    input  [             5:0] ms_free_count,
    input                     ms_maint_free,

    output                    tp_alloc_valid_t3,
    output [             1:0] tp_alloc_kind_t3,
    output [            41:0] tp_alloc_line_t3,
    output [$clog2(SETS)-1:0] tp_alloc_set_t3,
    output [             3:0] tp_alloc_way_t3,
    output [             3:0] tp_alloc_src_t3,
    output [             3:0] tp_alloc_opcode_t3,
    output [             1:0] tp_alloc_gnt_state_t3,
    output                    tp_alloc_gnt_data_t3,
    output                    tp_alloc_gnt_t3,
    output                    tp_alloc_credit_t3,
    output [            14:0] tp_alloc_dir_t3,
    output [             7:0] tp_alloc_snp_targets_t3,
    output                    tp_alloc_snp_opcode_t3,
    output                    tp_alloc_victim_t3,
    output [            41:0] tp_alloc_victim_line_t3,
    output [            14:0] tp_alloc_victim_dir_t3,
    output                    tp_alloc_wb_t3,
    output [             4:0] tp_alloc_wb_idx_t3,
    output                    tp_alloc_hold_t3,
    input  [             5:0] ms_alloc_idx,
    output                    tp_merge_valid_t3,
    output [             5:0] tp_merge_idx_t3,
    output                    tp_merge_adopt_t3,
    output                    tp_release_valid_t3,
    output [             5:0] tp_release_idx_t3,

    input                    ms_retire_valid,
    input [             5:0] ms_retire_idx,
    input [$clog2(SETS)-1:0] ms_retire_set,
    input                    ms_held_valid,
    input [             5:0] ms_held_idx,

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
    output [             5:0] tp_cmp_done_idx,

    output [ 8:0] tp_gntd_avail,
    output [ 8:0] tp_gntn_avail,
    input         ms_gntd_take,
    input  [ 3:0] ms_gntd_dest,
    input  [ 8:0] ms_gntd_wait,
    input         ms_gntn_valid,
    output        tp_gntn_ready,
    input  [52:0] ms_gntn_hdr,

    output       tp_gnt_issue_valid_t4,
    output [3:0] tp_gnt_issue_dest_t4,
    input  [7:0] sn_block_src,

    // data array requests
    output                    tp_dreq_valid_t4,
    output [             2:0] tp_dreq_op_t4,
    output [            41:0] tp_dreq_line_t4,
    output [$clog2(SETS)-1:0] tp_dreq_set_t4,
    output [             3:0] tp_dreq_way_t4,
    output [           511:0] tp_dreq_data_t4,
    output [            63:0] tp_dreq_mask_t4,
    output [             1:0] tp_dreq_poison_t4,
    output [            52:0] tp_dreq_gnt_hdr_t4,
    output [             4:0] tp_dreq_wb_idx_t4,
    output [             3:0] tp_dreq_amo_op_t4,
    output                    tp_dreq_amo_size_t4,
    output [             5:0] tp_dreq_amo_offset_t4,
    input                     dt_hold,

    // writeback entries
    input         mm_wb_avail,
    input  [ 4:0] mm_wb_free_idx,
    output        tp_wb_alloc_t3,
    output [41:0] tp_wb_line_t3,
    output        tp_wb_array_t3,
    output        tp_wb_wait_t3,
    output        tp_wb_poison_t3,
    input         mm_wb_freed,
    input  [ 4:0] mm_wb_freed_idx
);

  localparam SW = $clog2(SETS);
  localparam TAG_ROW_W = 16 * (41 - SW);
  localparam STATE_ROW_W = 16 * 15;

  // T0 choice
  wire                   inq_enable_t0;
  wire [            8:0] gntd_ok_t0;
  wire [            8:0] gntn_ok_t0;
  wire [            8:0] block_t0;
  wire                   inq_valid_t0;
  wire [            5:0] pick_slot_t0;
  wire [           61:0] inq_hdr_t0;
  wire                   pick_evict_t0;
  wire                   pick_ecc_replayed_t0;
  wire                   pick_owner_t0;
  wire                   pick_take_gntd_t0;
  wire                   pick_take_gntn_t0;
  wire                   svc_valid_t0;
  wire                   svc_force_t0;
  wire                   svc_pick_t0;
  wire [           41:0] svc_line_t0;
  wire [            1:0] svc_kind_t0;
  wire [            1:0] svc_op_t0;
  wire                   svc_ecc_replayed_t0;

  // lookup in T3
  wire                   t3_valid;
  wire [           61:0] t3_hdr;
  wire [           41:0] t3_line;
  wire [            5:0] t3_slot;
  wire                   t3_evict;
  wire                   t3_ecc_replayed;
  wire                   t3_owner;
  wire                   t3_took_gntd;
  wire                   t3_took_gntn;
  wire                   t3_service;
  wire [            1:0] t3_svc_kind;
  wire [            1:0] t3_svc_op;
  wire                   t3_svc_valid;
  wire                   t3_svc_real_line;
  wire                   done_valid_t3;
  wire [  TAG_ROW_W-1:0] row_tag_t3;
  wire [STATE_ROW_W-1:0] row_state_t3;
  wire [           15:0] row_oos_t3;
  wire                   hit_t3;
  wire [           15:0] hit_onehot_t3;
  wire [            3:0] t3_hit_way;
  wire [           15:0] tag_err_single_t3;
  wire [           15:0] tag_err_double_t3;
  wire [           15:0] state_err_single_t3;
  wire [           15:0] state_err_double_t3;
  wire [            3:0] t3_err_way;
  wire [            7:0] t3_err_syndrome;
  wire                   ecc_stale_t3;
  wire                   t3_cam_hit;
  wire [            5:0] t3_cam_idx;
  wire                   t3_cam_victim;
  wire                   t3_cam_mergeable;
  wire                   t3_cam_adopt;
  wire                   t3_cam_held;
  wire [           15:0] t3_set_ways;
  wire                   t3_same_line;
  wire                   t3_same_set;
  wire                   t3_race_entry;
  wire                   t3_race_maint;
  wire                   t3_race_any;
  wire                   t3_race_set;
  wire                   t3_race_wb;

  // lookup in T4
  wire                   t4_alloc_valid;
  wire [            1:0] t4_alloc_kind;
  wire [            5:0] t4_alloc_idx;
  wire [            3:0] t4_alloc_way;
  wire                   t4_merge_valid;
  wire [            5:0] t4_merge_idx;

  // input queue slots
  wire [            1:0] done_action_t3;
  wire [            1:0] done_wait_t3;
  wire [            5:0] done_entry_t3;
  wire                   done_ecc_t3;
  wire                   done_owner_t3;
  wire                   inq_wb_freed;
  wire                   svc_set_left_valid;
  wire [         SW-1:0] svc_set_left;

  // decision
  wire                   return_gntd_t3;
  wire                   return_gntn_t3;
  wire                   row_write_t3;
  wire                   row_repair_t3;
  wire [           15:0] row_tag_mask_t3;
  wire [  TAG_ROW_W-1:0] row_tag_data_t3;
  wire [           15:0] row_state_mask_t3;
  wire [STATE_ROW_W-1:0] row_state_data_t3;
  wire [           15:0] row_oos_mask_t3;
  wire                   dreq_valid_t3;
  wire [            2:0] dreq_op_t3;
  wire [            3:0] dreq_way_t3;
  wire [           41:0] dreq_line_t3;
  wire [            1:0] grant_state_t3;
  wire                   grant_error_t3;
  wire                   gntn_valid_t3;
  wire                   err_valid_t3;
  wire [            3:0] err_kind_t3;
  wire [           47:0] err_addr_t3;
  wire [            3:0] err_way_t3;
  wire [            7:0] err_syndrome_t3;
  wire [           14:0] event_t3;
  wire [            5:0] held_idx_t3;
  wire [           15:0] reserved_t3;
  wire                   maint_free_t3;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   line_held_t3;
  wire                   acted_t3;
  /* verilator lint_on UNUSEDSIGNAL */

  // service lookups
  wire [            1:0] svc_action_t3;
  wire [            1:0] svc_wait_t3;
  wire [            5:0] svc_entry_t3;
  wire                   svc_acted_t3;
  wire                   svc_alloc_t3;
  wire [            3:0] svc_way_t3;
  wire [           41:0] svc_line_t3;
  wire [           14:0] svc_dir_t3;
  wire                   svc_keep_t3;
  wire [            7:0] svc_targets_t3;
  wire                   svc_snoop_t3;
  wire                   svc_wb_t3;
  wire                   svc_wb_array_t3;
  wire                   svc_wb_wait_t3;
  wire                   svc_dreq_t3;
  wire [            2:0] svc_dreq_op_t3;
  wire [           15:0] svc_drop_t3;
  wire [           15:0] svc_clean_t3;
  wire                   svc_applied_t3;
  wire                   flush_lock_t3;
  wire                   flush_wb_claim;
  wire                   flush_wb_release;
  wire                   mnt_wb_claim;
  wire                   mnt_wb_release;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   flush_walking;
  wire                   flush_parked;
  wire [         SW-1:0] flush_walk_set;
  wire                   scrub_walking;
  wire                   scrub_parked;
  wire [         SW-1:0] scrub_walk_set;
  wire                   walk_outcome_t3;
  wire                   walk_progress_t3;
  /* verilator lint_on UNUSEDSIGNAL */

  yl2_tagpipe_inq #(
      .SETS  (SETS),
      .AMO_EN(AMO_EN)
  ) u_inq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .xb_req_valid        (xb_req_valid),
      .xb_req_hdr          (xb_req_hdr),
      .xb_req_data         (xb_req_data),
      .xb_req_mask         (xb_req_mask),
      .xb_req_poison       (xb_req_poison),
      .xb_req_last         (xb_req_last),
      .xb_evict_valid      (xb_evict_valid),
      .xb_evict_hdr        (xb_evict_hdr),
      .xb_evict_data       (xb_evict_data),
      .xb_evict_poison     (xb_evict_poison),
      .xb_evict_last       (xb_evict_last),
      .bk_req_credit       (bk_req_credit),
      .bk_evict_credit     (bk_evict_credit),
      .pick_enable_t0      (inq_enable_t0),
      .gntd_ok_t0          (gntd_ok_t0),
      .gntn_ok_t0          (gntn_ok_t0),
      .block_t0            (block_t0),
      .pick_valid_t0       (inq_valid_t0),
      .pick_slot_t0        (pick_slot_t0),
      .pick_hdr_t0         (inq_hdr_t0),
      .pick_evict_t0       (pick_evict_t0),
      .pick_ecc_replayed_t0(pick_ecc_replayed_t0),
      .pick_owner_t0       (pick_owner_t0),
      .pick_take_gntd_t0   (pick_take_gntd_t0),
      .pick_take_gntn_t0   (pick_take_gntn_t0),
      .done_valid_t3       (done_valid_t3),
      .done_slot_t3        (t3_slot),
      .done_action_t3      (done_action_t3),
      .done_wait_t3        (done_wait_t3),
      .done_entry_t3       (done_entry_t3),
      .done_ecc_t3         (done_ecc_t3),
      .done_owner_t3       (done_owner_t3),
      .ms_retire_valid     (ms_retire_valid),
      .ms_retire_idx       (ms_retire_idx),
      .ms_retire_set       (ms_retire_set),
      .ms_held_valid       (ms_held_valid),
      .ms_held_idx         (ms_held_idx),
      .mm_wb_freed         (inq_wb_freed),
      .svc_set_left_valid  (svc_set_left_valid),
      .svc_set_left        (svc_set_left),
      .payload_data_t4     (tp_dreq_data_t4),
      .payload_mask_t4     (tp_dreq_mask_t4),
      .payload_poison_t4   (tp_dreq_poison_t4)
  );

  yl2_tagpipe_svc #(
      .SETS(SETS),
      .BANK(BANK)
  ) u_svc (
      .clk                (clk),
      .rst_n              (rst_n),
      .dir_init_done      (dir_init_done),
      .cs_mnt_valid       (cs_mnt_valid),
      .bk_mnt_ready       (bk_mnt_ready),
      .cs_mnt_op          (cs_mnt_op),
      .cs_mnt_by_way      (cs_mnt_by_way),
      .cs_mnt_addr        (cs_mnt_addr),
      .cs_mnt_set         (cs_mnt_set),
      .cs_mnt_way         (cs_mnt_way),
      .bk_mnt_done        (bk_mnt_done),
      .cs_flush_start     (cs_flush_start),
      .bk_flush_done      (bk_flush_done),
      .cs_scrub_tick      (cs_scrub_tick),
      .svc_valid_t0       (svc_valid_t0),
      .svc_force_t0       (svc_force_t0),
      .svc_pick_t0        (svc_pick_t0),
      .svc_line_t0        (svc_line_t0),
      .svc_kind_t0        (svc_kind_t0),
      .svc_op_t0          (svc_op_t0),
      .svc_ecc_replayed_t0(svc_ecc_replayed_t0),
      .t3_service         (t3_svc_valid),
      .t3_svc_kind        (t3_svc_kind),
      .t3_svc_op          (t3_svc_op),
      .t3_line            (t3_line),
      .row_tag            (row_tag_t3),
      .row_state          (row_state_t3),
      .row_oos            (row_oos_t3),
      .t3_reserved        (reserved_t3),
      .t3_hit             (hit_t3),
      .t3_hit_way         (t3_hit_way),
      .t3_line_held       (line_held_t3),
      .t3_held_idx        (held_idx_t3),
      .maint_free_t3      (maint_free_t3),
      .mm_wb_avail        (mm_wb_avail),
      .mm_wb_free_idx     (mm_wb_free_idx),
      .svc_action_t3      (svc_action_t3),
      .svc_wait_t3        (svc_wait_t3),
      .svc_entry_t3       (svc_entry_t3),
      .svc_acted_t3       (svc_acted_t3),
      .svc_alloc_t3       (svc_alloc_t3),
      .svc_way_t3         (svc_way_t3),
      .svc_line_t3        (svc_line_t3),
      .svc_dir_t3         (svc_dir_t3),
      .svc_keep_t3        (svc_keep_t3),
      .svc_targets_t3     (svc_targets_t3),
      .svc_snoop_t3       (svc_snoop_t3),
      .svc_wb_t3          (svc_wb_t3),
      .svc_wb_array_t3    (svc_wb_array_t3),
      .svc_wb_wait_t3     (svc_wb_wait_t3),
      .svc_dreq_t3        (svc_dreq_t3),
      .svc_dreq_op_t3     (svc_dreq_op_t3),
      .svc_drop_t3        (svc_drop_t3),
      .svc_clean_t3       (svc_clean_t3),
      .svc_applied_t3     (svc_applied_t3),
      .done_action_t3     (done_action_t3),
      .done_wait_t3       (done_wait_t3),
      .done_entry_t3      (done_entry_t3),
      .done_ecc_t3        (done_ecc_t3),
      .tp_wb_alloc_t3     (tp_wb_alloc_t3),
      .tp_release_valid_t3(tp_release_valid_t3),
      .ms_retire_valid    (ms_retire_valid),
      .ms_retire_idx      (ms_retire_idx),
      .ms_retire_set      (ms_retire_set),
      .ms_held_valid      (ms_held_valid),
      .ms_held_idx        (ms_held_idx),
      .mm_wb_freed        (mm_wb_freed),
      .mm_wb_freed_idx    (mm_wb_freed_idx),
      .flush_lock_t3      (flush_lock_t3),
      .flush_wb_claim     (flush_wb_claim),
      .flush_wb_release   (flush_wb_release),
      .mnt_wb_claim       (mnt_wb_claim),
      .mnt_wb_release     (mnt_wb_release),
      .svc_set_left_valid (svc_set_left_valid),
      .svc_set_left       (svc_set_left),
      .flush_walking      (flush_walking),
      .flush_parked       (flush_parked),
      .flush_walk_set     (flush_walk_set),
      .scrub_walking      (scrub_walking),
      .scrub_parked       (scrub_parked),
      .scrub_walk_set     (scrub_walk_set),
      .walk_outcome_t3    (walk_outcome_t3),
      .walk_progress_t3   (walk_progress_t3)
  );

  yl2_tagpipe_dec #(
      .SETS   (SETS),
      .PART_EN(PART_EN),
      .AMO_EN (AMO_EN)
  ) u_dec (
      .t3_valid               (t3_valid),
      .t3_hdr                 (t3_hdr),
      .t3_evict               (t3_evict),
      .t3_ecc_replayed        (t3_ecc_replayed),
      .t3_owner               (t3_owner),
      .t3_took_gntd           (t3_took_gntd),
      .t3_took_gntn           (t3_took_gntn),
      .t3_service             (t3_service),
      .t3_svc_real_line       (t3_svc_real_line),
      .svc_action_t3          (svc_action_t3),
      .svc_wait_t3            (svc_wait_t3),
      .svc_entry_t3           (svc_entry_t3),
      .svc_acted_t3           (svc_acted_t3),
      .svc_alloc_t3           (svc_alloc_t3),
      .svc_way_t3             (svc_way_t3),
      .svc_line_t3            (svc_line_t3),
      .svc_dir_t3             (svc_dir_t3),
      .svc_keep_t3            (svc_keep_t3),
      .svc_targets_t3         (svc_targets_t3),
      .svc_snoop_t3           (svc_snoop_t3),
      .svc_wb_t3              (svc_wb_t3),
      .svc_wb_array_t3        (svc_wb_array_t3),
      .svc_wb_wait_t3         (svc_wb_wait_t3),
      .svc_dreq_t3            (svc_dreq_t3),
      .svc_dreq_op_t3         (svc_dreq_op_t3),
      .svc_drop_t3            (svc_drop_t3),
      .svc_clean_t3           (svc_clean_t3),
      .svc_applied_t3         (svc_applied_t3),
      .row_tag                (row_tag_t3),
      .row_state              (row_state_t3),
      .row_oos                (row_oos_t3),
      .t3_hit                 (hit_t3),
      .t3_hit_onehot          (hit_onehot_t3),
      .t3_hit_way             (t3_hit_way),
      .tag_err_single         (tag_err_single_t3),
      .tag_err_double         (tag_err_double_t3),
      .state_err_single       (state_err_single_t3),
      .state_err_double       (state_err_double_t3),
      .t3_err_way             (t3_err_way),
      .t3_err_syndrome        (t3_err_syndrome),
      .ecc_stale              (ecc_stale_t3),
      .t3_cam_hit             (t3_cam_hit),
      .t3_cam_idx             (t3_cam_idx),
      .t3_cam_victim          (t3_cam_victim),
      .t3_cam_mergeable       (t3_cam_mergeable),
      .t3_cam_adopt           (t3_cam_adopt),
      .t3_cam_held            (t3_cam_held),
      .t3_set_ways            (t3_set_ways),
      .t3_same_line           (t3_same_line),
      .t3_same_set            (t3_same_set),
      .t4_alloc_valid         (t4_alloc_valid),
      .t4_alloc_kind          (t4_alloc_kind),
      .t4_alloc_idx           (t4_alloc_idx),
      .t4_alloc_way           (t4_alloc_way),
      .t4_merge_valid         (t4_merge_valid),
      .t4_merge_idx           (t4_merge_idx),
      .t3_race_entry          (t3_race_entry),
      .t3_race_maint          (t3_race_maint),
      .t3_race_any            (t3_race_any),
      .t3_race_set            (t3_race_set),
      .t3_race_wb             (t3_race_wb),
      .ms_retire_valid        (ms_retire_valid),
      .ms_retire_idx          (ms_retire_idx),
      .ms_retire_set          (ms_retire_set),
      .ms_held_valid          (ms_held_valid),
      .ms_held_idx            (ms_held_idx),
      .mm_wb_freed            (mm_wb_freed),
      .ms_free_count          (ms_free_count),
      .ms_maint_free          (ms_maint_free),
      .ms_alloc_idx           (ms_alloc_idx),
      .mm_wb_avail            (mm_wb_avail),
      .mm_wb_free_idx         (mm_wb_free_idx),
      .cfg_class_of_src       (cfg_class_of_src),
      .cfg_way_mask           (cfg_way_mask),
      .t3_flush_lock          (flush_lock_t3),
      .flush_wb_claim         (flush_wb_claim),
      .mnt_wb_claim           (mnt_wb_claim),
      .tp_alloc_valid_t3      (tp_alloc_valid_t3),
      .tp_alloc_kind_t3       (tp_alloc_kind_t3),
      .tp_alloc_line_t3       (tp_alloc_line_t3),
      .tp_alloc_set_t3        (tp_alloc_set_t3),
      .tp_alloc_way_t3        (tp_alloc_way_t3),
      .tp_alloc_src_t3        (tp_alloc_src_t3),
      .tp_alloc_opcode_t3     (tp_alloc_opcode_t3),
      .tp_alloc_gnt_state_t3  (tp_alloc_gnt_state_t3),
      .tp_alloc_gnt_data_t3   (tp_alloc_gnt_data_t3),
      .tp_alloc_gnt_t3        (tp_alloc_gnt_t3),
      .tp_alloc_credit_t3     (tp_alloc_credit_t3),
      .tp_alloc_dir_t3        (tp_alloc_dir_t3),
      .tp_alloc_snp_targets_t3(tp_alloc_snp_targets_t3),
      .tp_alloc_snp_opcode_t3 (tp_alloc_snp_opcode_t3),
      .tp_alloc_victim_t3     (tp_alloc_victim_t3),
      .tp_alloc_victim_line_t3(tp_alloc_victim_line_t3),
      .tp_alloc_victim_dir_t3 (tp_alloc_victim_dir_t3),
      .tp_alloc_wb_t3         (tp_alloc_wb_t3),
      .tp_alloc_wb_idx_t3     (tp_alloc_wb_idx_t3),
      .tp_alloc_hold_t3       (tp_alloc_hold_t3),
      .tp_merge_valid_t3      (tp_merge_valid_t3),
      .tp_merge_idx_t3        (tp_merge_idx_t3),
      .tp_merge_adopt_t3      (tp_merge_adopt_t3),
      .tp_release_valid_t3    (tp_release_valid_t3),
      .tp_release_idx_t3      (tp_release_idx_t3),
      .tp_wb_alloc_t3         (tp_wb_alloc_t3),
      .tp_wb_line_t3          (tp_wb_line_t3),
      .tp_wb_array_t3         (tp_wb_array_t3),
      .tp_wb_wait_t3          (tp_wb_wait_t3),
      .tp_wb_poison_t3        (tp_wb_poison_t3),
      .done_action_t3         (done_action_t3),
      .done_wait_t3           (done_wait_t3),
      .done_entry_t3          (done_entry_t3),
      .done_ecc_t3            (done_ecc_t3),
      .done_owner_t3          (done_owner_t3),
      .return_gntd_t3         (return_gntd_t3),
      .return_gntn_t3         (return_gntn_t3),
      .row_write_t3           (row_write_t3),
      .row_repair_t3          (row_repair_t3),
      .row_tag_mask_t3        (row_tag_mask_t3),
      .row_tag_data_t3        (row_tag_data_t3),
      .row_state_mask_t3      (row_state_mask_t3),
      .row_state_data_t3      (row_state_data_t3),
      .row_oos_mask_t3        (row_oos_mask_t3),
      .dreq_valid_t3          (dreq_valid_t3),
      .dreq_op_t3             (dreq_op_t3),
      .dreq_way_t3            (dreq_way_t3),
      .dreq_line_t3           (dreq_line_t3),
      .grant_state_t3         (grant_state_t3),
      .grant_error_t3         (grant_error_t3),
      .gntn_valid_t3          (gntn_valid_t3),
      .err_valid_t3           (err_valid_t3),
      .err_kind_t3            (err_kind_t3),
      .err_addr_t3            (err_addr_t3),
      .err_way_t3             (err_way_t3),
      .err_syndrome_t3        (err_syndrome_t3),
      .event_t3               (event_t3),
      .held_idx_t3            (held_idx_t3),
      .reserved_t3            (reserved_t3),
      .maint_free_t3          (maint_free_t3),
      .line_held_t3           (line_held_t3),
      .acted_t3               (acted_t3)
  );

  yl2_tagpipe_stage #(
      .SETS(SETS)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .dir_init_done(dir_init_done),
      .dt_hold(dt_hold),
      .xb_gntd_credit(xb_gntd_credit),
      .xb_gntn_credit(xb_gntn_credit),
      .sn_block_src(sn_block_src),
      .ms_gntd_take(ms_gntd_take),
      .ms_gntd_dest(ms_gntd_dest),
      .ms_gntd_wait(ms_gntd_wait),
      .tp_gntd_avail(tp_gntd_avail),
      .tp_gntn_avail(tp_gntn_avail),
      .inq_enable_t0(inq_enable_t0),
      .gntd_ok_t0(gntd_ok_t0),
      .gntn_ok_t0(gntn_ok_t0),
      .block_t0(block_t0),
      .inq_valid_t0(inq_valid_t0),
      .pick_slot_t0(pick_slot_t0),
      .inq_hdr_t0(inq_hdr_t0),
      .pick_evict_t0(pick_evict_t0),
      .pick_ecc_replayed_t0(pick_ecc_replayed_t0),
      .pick_owner_t0(pick_owner_t0),
      .pick_take_gntd_t0(pick_take_gntd_t0),
      .pick_take_gntn_t0(pick_take_gntn_t0),
      .svc_valid_t0(svc_valid_t0),
      .svc_force_t0(svc_force_t0),
      .svc_pick_t0(svc_pick_t0),
      .svc_line_t0(svc_line_t0),
      .svc_kind_t0(svc_kind_t0),
      .svc_op_t0(svc_op_t0),
      .svc_ecc_replayed_t0(svc_ecc_replayed_t0),
      .tp_dir_ren_t0(tp_dir_ren_t0),
      .tp_dir_raddr_t0(tp_dir_raddr_t0),
      .dir_tag_code_t1(dir_tag_code_t1),
      .dir_state_code_t1(dir_state_code_t1),
      .dir_oos_t1(dir_oos_t1),
      .tp_dir_wen(tp_dir_wen),
      .tp_dir_waddr(tp_dir_waddr),
      .tp_dir_tag_wmask(tp_dir_tag_wmask),
      .tp_dir_tag_wdata(tp_dir_tag_wdata),
      .tp_dir_state_wmask(tp_dir_state_wmask),
      .tp_dir_state_wdata(tp_dir_state_wdata),
      .tp_dir_oos_wmask(tp_dir_oos_wmask),
      .tp_dir_oos_wdata(tp_dir_oos_wdata),
      .tp_cam_line_t2(tp_cam_line_t2),
      .tp_cam_set_t2(tp_cam_set_t2),
      .ms_cam_hit_t2(ms_cam_hit_t2),
      .ms_cam_idx_t2(ms_cam_idx_t2),
      .ms_cam_victim_t2(ms_cam_victim_t2),
      .ms_cam_mergeable_t2(ms_cam_mergeable_t2),
      .ms_cam_adopt_t2(ms_cam_adopt_t2),
      .ms_cam_held_t2(ms_cam_held_t2),
      .ms_set_ways_t2(ms_set_ways_t2),
      .ms_retire_valid(ms_retire_valid),
      .ms_retire_idx(ms_retire_idx),
      .ms_retire_set(ms_retire_set),
      .ms_held_valid(ms_held_valid),
      .ms_held_idx(ms_held_idx),
      .mm_wb_freed(mm_wb_freed),
      .flush_wb_release(flush_wb_release),
      .mnt_wb_release(mnt_wb_release),
      .inq_wb_freed(inq_wb_freed),
      .t3_valid(t3_valid),
      .t3_hdr(t3_hdr),
      .t3_line(t3_line),
      .t3_slot(t3_slot),
      .t3_evict(t3_evict),
      .t3_ecc_replayed(t3_ecc_replayed),
      .t3_owner(t3_owner),
      .t3_took_gntd(t3_took_gntd),
      .t3_took_gntn(t3_took_gntn),
      .t3_service(t3_service),
      .t3_svc_kind(t3_svc_kind),
      .t3_svc_op(t3_svc_op),
      .t3_svc_valid(t3_svc_valid),
      .t3_svc_real_line(t3_svc_real_line),
      .done_valid_t3(done_valid_t3),
      .row_tag_t3(row_tag_t3),
      .row_state_t3(row_state_t3),
      .row_oos_t3(row_oos_t3),
      .hit_t3(hit_t3),
      .hit_onehot_t3(hit_onehot_t3),
      .t3_hit_way(t3_hit_way),
      .tag_err_single_t3(tag_err_single_t3),
      .tag_err_double_t3(tag_err_double_t3),
      .state_err_single_t3(state_err_single_t3),
      .state_err_double_t3(state_err_double_t3),
      .t3_err_way(t3_err_way),
      .t3_err_syndrome(t3_err_syndrome),
      .ecc_stale_t3(ecc_stale_t3),
      .t3_cam_hit(t3_cam_hit),
      .t3_cam_idx(t3_cam_idx),
      .t3_cam_victim(t3_cam_victim),
      .t3_cam_mergeable(t3_cam_mergeable),
      .t3_cam_adopt(t3_cam_adopt),
      .t3_cam_held(t3_cam_held),
      .t3_set_ways(t3_set_ways),
      .t3_same_line(t3_same_line),
      .t3_same_set(t3_same_set),
      .t3_race_entry(t3_race_entry),
      .t3_race_maint(t3_race_maint),
      .t3_race_any(t3_race_any),
      .t3_race_set(t3_race_set),
      .t3_race_wb(t3_race_wb),
      .return_gntd_t3(return_gntd_t3),
      .return_gntn_t3(return_gntn_t3),
      .row_write_t3(row_write_t3),
      .row_repair_t3(row_repair_t3),
      .row_tag_mask_t3(row_tag_mask_t3),
      .row_tag_data_t3(row_tag_data_t3),
      .row_state_mask_t3(row_state_mask_t3),
      .row_state_data_t3(row_state_data_t3),
      .row_oos_mask_t3(row_oos_mask_t3),
      .dreq_valid_t3(dreq_valid_t3),
      .dreq_op_t3(dreq_op_t3),
      .dreq_way_t3(dreq_way_t3),
      .dreq_line_t3(dreq_line_t3),
      .grant_state_t3(grant_state_t3),
      .grant_error_t3(grant_error_t3),
      .gntn_valid_t3(gntn_valid_t3),
      .err_valid_t3(err_valid_t3),
      .err_kind_t3(err_kind_t3),
      .err_addr_t3(err_addr_t3),
      .err_way_t3(err_way_t3),
      .err_syndrome_t3(err_syndrome_t3),
      .event_t3(event_t3),
      .tp_alloc_valid_t3(tp_alloc_valid_t3),
      .tp_alloc_kind_t3(tp_alloc_kind_t3),
      .tp_alloc_way_t3(tp_alloc_way_t3),
      .tp_merge_valid_t3(tp_merge_valid_t3),
      .tp_merge_idx_t3(tp_merge_idx_t3),
      .ms_alloc_idx(ms_alloc_idx),
      .mm_wb_free_idx(mm_wb_free_idx),
      .t4_alloc_valid(t4_alloc_valid),
      .t4_alloc_kind(t4_alloc_kind),
      .t4_alloc_idx(t4_alloc_idx),
      .t4_alloc_way(t4_alloc_way),
      .t4_merge_valid(t4_merge_valid),
      .t4_merge_idx(t4_merge_idx),
      .tp_err_valid(tp_err_valid),
      .tp_err_kind(tp_err_kind),
      .tp_err_addr(tp_err_addr),
      .tp_err_way(tp_err_way),
      .tp_err_syndrome(tp_err_syndrome),
      .tp_event(tp_event),
      .tp_dreq_valid_t4(tp_dreq_valid_t4),
      .tp_dreq_op_t4(tp_dreq_op_t4),
      .tp_dreq_line_t4(tp_dreq_line_t4),
      .tp_dreq_set_t4(tp_dreq_set_t4),
      .tp_dreq_way_t4(tp_dreq_way_t4),
      .tp_dreq_gnt_hdr_t4(tp_dreq_gnt_hdr_t4),
      .tp_dreq_wb_idx_t4(tp_dreq_wb_idx_t4),
      .tp_dreq_amo_op_t4(tp_dreq_amo_op_t4),
      .tp_dreq_amo_size_t4(tp_dreq_amo_size_t4),
      .tp_dreq_amo_offset_t4(tp_dreq_amo_offset_t4),
      .ms_gntn_valid(ms_gntn_valid),
      .tp_gntn_ready(tp_gntn_ready),
      .ms_gntn_hdr(ms_gntn_hdr),
      .bk_gntn_valid(bk_gntn_valid),
      .bk_gntn_hdr(bk_gntn_hdr),
      .tp_gnt_issue_valid_t4(tp_gnt_issue_valid_t4),
      .tp_gnt_issue_dest_t4(tp_gnt_issue_dest_t4),
      .ms_cmp_valid(ms_cmp_valid),
      .tp_cmp_ready(tp_cmp_ready),
      .ms_cmp_idx(ms_cmp_idx),
      .ms_cmp_set(ms_cmp_set),
      .ms_cmp_way(ms_cmp_way),
      .ms_cmp_tag_we(ms_cmp_tag_we),
      .ms_cmp_tag_valid(ms_cmp_tag_valid),
      .ms_cmp_line(ms_cmp_line),
      .ms_cmp_dir(ms_cmp_dir),
      .tp_cmp_done_valid(tp_cmp_done_valid),
      .tp_cmp_done_idx(tp_cmp_done_idx)
  );

endmodule
