module yl2_tagpipe_dec #(
    parameter SETS    = 512,
    parameter PART_EN = 1,
    parameter AMO_EN  = 1
) (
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

    // decision of a maintenance, flush or scrub lookup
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
    output reg   svc_applied_t3,

    // row with every write up to this cycle
    input [16*(41-$clog2(SETS))-1:0] row_tag,
    input [               16*15-1:0] row_state,
    input [                    15:0] row_oos,
    input                            t3_hit,
    input [                    15:0] t3_hit_onehot,
    input [                     3:0] t3_hit_way,

    // check results, cleared for ways rewritten since the read
    input [15:0] tag_err_single,
    input [15:0] tag_err_double,
    input [15:0] state_err_single,
    input [15:0] state_err_double,
    input [ 3:0] t3_err_way,
    input [ 7:0] t3_err_syndrome,
    input        ecc_stale,

    // entries seen at T2
    input        t3_cam_hit,
    input [ 5:0] t3_cam_idx,
    input        t3_cam_victim,
    input        t3_cam_mergeable,
    input        t3_cam_adopt,
    input        t3_cam_held,
    input [15:0] t3_set_ways,

    // the lookup one ahead, now in T4
    input       t3_same_line,
    input       t3_same_set,
    input       t4_alloc_valid,
    input [1:0] t4_alloc_kind,
    input [5:0] t4_alloc_idx,
    input [3:0] t4_alloc_way,
    input       t4_merge_valid,
    input [5:0] t4_merge_idx,

    // events since T2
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

    // resources
    input [5:0] ms_free_count,
    input       ms_maint_free,
    input [5:0] ms_alloc_idx,
    input       mm_wb_avail,
    input [4:0] mm_wb_free_idx,

    input [17:0] cfg_class_of_src,
    input [63:0] cfg_way_mask,

    // held back for the flush walk
    input t3_flush_lock,
    input flush_wb_claim,
    input mnt_wb_claim,

    // miss entry allocation and merge
    output reg                    tp_alloc_valid_t3,
    output reg [             1:0] tp_alloc_kind_t3,
    output reg [            41:0] tp_alloc_line_t3,
    output     [$clog2(SETS)-1:0] tp_alloc_set_t3,
    output reg [             3:0] tp_alloc_way_t3,
    output     [             3:0] tp_alloc_src_t3,
    output     [             3:0] tp_alloc_opcode_t3,
    output reg [             1:0] tp_alloc_gnt_state_t3,
    output reg                    tp_alloc_gnt_data_t3,
    output reg                    tp_alloc_gnt_t3,
    output reg                    tp_alloc_credit_t3,
    output reg [            14:0] tp_alloc_dir_t3,
    output reg [             7:0] tp_alloc_snp_targets_t3,
    output reg                    tp_alloc_snp_opcode_t3,
    output reg                    tp_alloc_victim_t3,
    output     [            41:0] tp_alloc_victim_line_t3,
    output     [            14:0] tp_alloc_victim_dir_t3,
    output reg                    tp_alloc_wb_t3,
    output     [             4:0] tp_alloc_wb_idx_t3,
    output reg                    tp_alloc_hold_t3,
    output reg                    tp_merge_valid_t3,
    output     [             5:0] tp_merge_idx_t3,
    output reg                    tp_merge_adopt_t3,

    // release of a held entry by its requester's replay
    output reg                    tp_release_valid_t3,
    output     [             5:0] tp_release_idx_t3,

    // writeback entry
    output reg        tp_wb_alloc_t3,
    output reg [41:0] tp_wb_line_t3,
    output reg        tp_wb_array_t3,
    output reg        tp_wb_wait_t3,
    output reg        tp_wb_poison_t3,

    // slot outcome and credits
    output reg [1:0] done_action_t3,
    output reg [1:0] done_wait_t3,
    output reg [5:0] done_entry_t3,
    output reg       done_ecc_t3,
    output           done_owner_t3,
    output           return_gntd_t3,
    output           return_gntn_t3,

    // work for T4
    output                                row_write_t3,
    output reg                            row_repair_t3,
    output     [                    15:0] row_tag_mask_t3,
    output     [16*(41-$clog2(SETS))-1:0] row_tag_data_t3,
    output     [                    15:0] row_state_mask_t3,
    output     [               16*15-1:0] row_state_data_t3,
    output     [                    15:0] row_oos_mask_t3,
    output reg                            dreq_valid_t3,
    output reg [                     2:0] dreq_op_t3,
    output reg [                     3:0] dreq_way_t3,
    output reg [                    41:0] dreq_line_t3,
    output reg [                     1:0] grant_state_t3,
    output reg                            grant_error_t3,
    output reg                            gntn_valid_t3,
    output reg                            err_valid_t3,
    output reg [                     3:0] err_kind_t3,
    output reg [                    47:0] err_addr_t3,
    output reg [                     3:0] err_way_t3,
    output reg [                     7:0] err_syndrome_t3,

    // bank events of the lookup, one bit per event code
    output [14:0] event_t3,

    // for the service walks
    output [ 5:0] held_idx_t3,
    output [15:0] reserved_t3,
    output        maint_free_t3,

    // for the checker
    output line_held_t3,
    output acted_t3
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
  localparam DIR_W = YL2_DIR_W;

  localparam [3:0] ERR_TAG_CORRECTED = 4'd2;
  localparam [3:0] ERR_TAG_FATAL = 4'd3;

  // request fields
  wire [3:0] raw_opcode = t3_hdr[YL2_REQ_OPC_LSB+:YL2_OPC_W];
  wire [3:0] source = t3_hdr[YL2_REQ_SRC_LSB+:YL2_SRC_W];
  wire [41:0] line = t3_hdr[YL2_ADDR_W-1:YL2_OFFSET_W];
  wire [SW-1:0] set = line[YL2_BANK_W+:SW];
  wire is_core = !source[3];
  wire [11:0] unused_hdr_bits = {t3_hdr[57:52], t3_hdr[5:0]};
  wire [7:0] requester_bit = is_core ? (8'd1 << source[2:0]) : 8'd0;

  // the I/O source holds no copies, so its line reads are served as uncached reads
  wire io_read = !is_core && (raw_opcode == YL2_OPC_READ_SHARED ||
      raw_opcode == YL2_OPC_READ_UNIQUE || raw_opcode == YL2_OPC_UPGRADE);
  wire [3:0] opcode = io_read ? YL2_OPC_READ_UNCACHED : raw_opcode;

  assign tp_alloc_set_t3    = set;
  assign tp_alloc_src_t3    = source;
  assign tp_alloc_opcode_t3 = raw_opcode;

  // ways of the row
  wire [  WAYS-1:0] way_valid;
  wire [  WAYS-1:0] way_held;
  wire [  WAYS-1:0] way_owned;
  wire [2*WAYS-1:0] way_rrpv;
  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [DIR_W-1:0] word = row_state[way*DIR_W+:DIR_W];
      assign way_valid[way] = row_tag[way*TAG_DATA_W+TAG_W];
      assign way_owned[way] = word[YL2_DIR_OWNER_VALID_BIT];
      assign way_held[way] = (word[YL2_DIR_SHARERS_LSB+:YL2_CORES] != 8'd0) || way_owned[way];
      assign way_rrpv[2*way+:2] = word[YL2_DIR_RRPV_LSB+:2];
    end
  endgenerate

  // directory word of the hit way
  reg [DIR_W-1:0] hit_dir;
  integer index;
  always @(*) begin
    hit_dir = {DIR_W{1'b0}};
    for (index = 0; index < WAYS; index = index + 1) begin
      if (t3_hit_onehot[index]) hit_dir = hit_dir | row_state[index*DIR_W+:DIR_W];
    end
  end

  wire [7:0] sharers = hit_dir[YL2_DIR_SHARERS_LSB+:YL2_CORES];
  wire [2:0] owner = hit_dir[YL2_DIR_OWNER_LSB+:YL2_CORE_W];
  wire owner_valid = hit_dir[YL2_DIR_OWNER_VALID_BIT];
  wire [7:0] others = sharers & ~requester_bit;
  wire requester_shares = (sharers & requester_bit) != 8'd0;
  wire owner_is_requester = owner_valid && is_core && (owner == source[2:0]);
  wire owner_is_other = owner_valid && !owner_is_requester;
  wire [7:0] owner_bit = 8'd1 << owner;

  // The requester's replay of a held entry acts on the line, which the entry
  // still holds: the replay of the slot that parked on its own allocation, or
  // the maintenance lookup for the held maintenance entry (a clean).
  wire own_request = t3_owner && !t3_service && !t3_evict;
  wire own_clean = t3_service && t3_svc_real_line && (t3_cam_idx == YL2_MSHR_MAINT);
  wire own_replay = t3_valid && t3_cam_hit && t3_cam_held && (own_request || own_clean);

  // line held by an entry, or by the lookup one ahead
  wire ahead_line = t3_same_line && t4_alloc_valid && (t4_alloc_kind != KIND_MAINT);
  wire ahead_way = t3_same_set && t4_alloc_valid && (t4_alloc_kind != KIND_UNCACHED) && t3_hit &&
      (t3_hit_way == t4_alloc_way);
  wire held_ahead = ahead_line || ahead_way;
  assign line_held_t3 = t3_valid && (!t3_service || t3_svc_real_line) &&
      ((t3_cam_hit && !own_replay) || held_ahead);
  wire [5:0] held_idx = t3_cam_hit ? t3_cam_idx : t4_alloc_idx;
  wire cam_retired = t3_race_entry || (ms_retire_valid && ms_retire_idx == t3_cam_idx) ||
      (ms_held_valid && ms_held_idx == t3_cam_idx);
  wire mergeable = t3_cam_hit && t3_cam_mergeable && !t3_cam_victim && !held_ahead &&
      !(t4_merge_valid && t4_merge_idx == t3_cam_idx) && !cam_retired;

  // resources
  wire entry_free = (ms_free_count != 6'd0);

  wire [1:0] class_id = cfg_class_of_src[2*source+:2];
  wire [WAYS-1:0] class_mask = cfg_way_mask[WAYS*class_id+:WAYS];
  wire [WAYS-1:0] ahead_reserved = (t3_same_set && t4_alloc_valid && t4_alloc_kind != KIND_UNCACHED) ?
      (16'd1 << t4_alloc_way) : 16'd0;

  wire victim_found;
  wire [3:0] victim_way;
  wire unused_victim_invalid;
  wire [WAYS-1:0] age_mask;
  wire [2*WAYS-1:0] age_rrpv;

  yl2_repl #(
      .PART_EN(PART_EN)
  ) u_repl (
      .tp_rp_valid      (way_valid),
      .tp_rp_held       (way_held),
      .tp_rp_rrpv       (way_rrpv),
      .tp_rp_in_service (~row_oos),
      .tp_rp_reserved   (t3_set_ways | ahead_reserved),
      .tp_rp_class_mask (class_mask),
      .rp_victim_found  (victim_found),
      .rp_victim_way    (victim_way),
      .rp_victim_invalid(unused_victim_invalid),
      .rp_age_mask      (age_mask),
      .rp_age_rrpv      (age_rrpv)
  );

  wire [WAYS-1:0] victim_onehot = 16'd1 << victim_way;
  wire [TAG_DATA_W-1:0] victim_tag = row_tag[victim_way*TAG_DATA_W+:TAG_DATA_W];
  wire [DIR_W-1:0] victim_dir = row_state[victim_way*DIR_W+:DIR_W];
  wire victim_valid = victim_tag[TAG_W];
  wire victim_dirty = victim_dir[YL2_DIR_DIRTY_BIT];
  wire victim_owned = victim_dir[YL2_DIR_OWNER_VALID_BIT];
  wire victim_needs_wb = victim_valid && (victim_dirty || victim_owned);

  assign tp_alloc_victim_line_t3 = {victim_tag[TAG_W-1:0], set, line[YL2_BANK_W-1:0]};
  assign tp_alloc_victim_dir_t3  = victim_dir;
  assign tp_alloc_wb_idx_t3      = mm_wb_free_idx;
  assign tp_merge_idx_t3         = t3_cam_idx;
  assign tp_release_idx_t3       = t3_cam_idx;

  // A lost state word of a way that an entry reserves is left to the entry, as
  // for a way written since the read. The completion writes the word again, or
  // the requester's replay of a held entry finds it lost and starts over.
  wire [WAYS-1:0] reserved_lost = state_err_double & ~tag_err_double & (t3_set_ways | ahead_reserved);
  wire [WAYS-1:0] state_double = state_err_double & ~reserved_lost;
  wire own_way_lost = (reserved_lost & t3_hit_onehot) != 16'd0;

  // check results
  wire [WAYS-1:0] any_err = tag_err_single | tag_err_double | state_err_single | state_double;
  wire err_seen = t3_valid && (any_err != 16'd0);
  wire err_fatal = (tag_err_double | state_double) != 16'd0;
  wire ecc_quiet = err_seen && ecc_stale;
  wire ecc_cancel = err_seen && !ecc_stale && (!t3_ecc_replayed || err_fatal);
  wire ecc_continue = err_seen && !ecc_stale && !ecc_cancel;

  // a way whose state is lost while its tag is intact needs the maintenance entry
  wire [WAYS-1:0] lost_state = state_double & ~tag_err_double & way_valid;
  wire [WAYS-1:0] maint_onehot = lowest_set(lost_state);
  wire [3:0] maint_way = onehot_way(maint_onehot);
  wire maint_needed = lost_state != 16'd0;
  wire ahead_maint = t4_alloc_valid && (t4_alloc_kind == KIND_MAINT);

  assign held_idx_t3   = held_idx;
  assign reserved_t3   = t3_set_ways | ahead_reserved;
  assign maint_free_t3 = ms_maint_free && !ahead_maint;
  wire maint_ready = maint_needed && ms_maint_free && mm_wb_avail && !ahead_maint;
  wire [TAG_W-1:0] maint_tag = row_tag[maint_way*TAG_DATA_W+:TAG_W];
  wire [DIR_W-1:0] maint_dir = {1'b0, 3'd0, 8'hff, 1'b1, YL2_RRPV_MAX};

  // ways taken out of use, keeping at least one in service
  wire [WAYS-1:0] lost_empty = state_double & ~tag_err_double & ~way_valid;
  wire [WAYS-1:0] take_out = tag_err_double | lost_empty | (maint_ready ? maint_onehot : 16'd0);
  wire [WAYS-1:0] remaining = ~row_oos & ~take_out;
  wire [WAYS-1:0] keep_way = (remaining == 16'd0) ? lowest_set(take_out) : 16'd0;
  wire [WAYS-1:0] oos_set = take_out & ~keep_way;

  wire [WAYS-1:0] repair_tag_mask = tag_err_single | tag_err_double;
  wire [WAYS-1:0] repair_state_mask = state_err_single | tag_err_double | (state_double & ~lost_state);

  // decision
  reg hit_write;
  reg [DIR_W-1:0] hit_new_dir;
  reg age_write;
  reg use_gntd;
  reg use_gntn;
  reg acted;
  reg served_hit;
  reg prefetch_dropped;

  localparam [DIR_W-1:0] DIR_ZERO = {DIR_W{1'b0}};

  task automatic park;
    input [1:0] kind;
    input [5:0] entry;
    begin
      done_action_t3 = ACT_PARK;
      done_wait_t3   = kind;
      done_entry_t3  = entry;
    end
  endtask

  task automatic transaction;
    input [7:0] targets;
    input snoop;
    input [1:0] state;
    input with_data;
    input with_grant;
    begin
      if (own_replay) begin
        park(WAIT_ENTRY, t3_cam_idx);
      end else if (t3_flush_lock) begin
        park(WAIT_SET, 6'd0);
      end else if (!entry_free) begin
        park(WAIT_ANY, 6'd0);
      end else begin
        tp_alloc_valid_t3       = 1'b1;
        tp_alloc_kind_t3        = KIND_TRANSACTION;
        tp_alloc_way_t3         = t3_hit_way;
        tp_alloc_dir_t3         = hit_dir;
        tp_alloc_snp_targets_t3 = targets;
        tp_alloc_snp_opcode_t3  = snoop;
        tp_alloc_gnt_state_t3   = state;
        tp_alloc_gnt_data_t3    = with_data;
        tp_alloc_gnt_t3         = with_grant;
        tp_alloc_credit_t3      = with_grant;
        use_gntd                = with_grant && with_data;
        use_gntn                = with_grant && !with_data;
        if (!with_grant) begin
          hold_credit();
          park(WAIT_ENTRY, ms_alloc_idx);
        end
        acted = 1'b1;
      end
    end
  endtask

  // A held WriteUncached keeps its dataless credit in the entry, and a held
  // Atomic has its entry take a data credit before it becomes held, so the
  // requester's replay needs no credit at T0.
  task automatic hold_credit;
    begin
      tp_alloc_hold_t3     = 1'b1;
      tp_alloc_gnt_data_t3 = (raw_opcode == YL2_OPC_ATOMIC);
      tp_alloc_credit_t3   = (raw_opcode == YL2_OPC_WRITE_UNCACHED);
      use_gntn             = (raw_opcode == YL2_OPC_WRITE_UNCACHED);
    end
  endtask

  task automatic grant_data;
    input [1:0] state;
    begin
      dreq_valid_t3  = 1'b1;
      dreq_op_t3     = DREQ_GRANT;
      dreq_way_t3    = t3_hit_way;
      grant_state_t3 = state;
      use_gntd       = 1'b1;
      acted          = 1'b1;
    end
  endtask

  task automatic grant_dataless;
    input [1:0] state;
    begin
      gntn_valid_t3  = 1'b1;
      grant_state_t3 = state;
      use_gntn       = 1'b1;
    end
  endtask

  task automatic new_dir;
    input [DIR_W-1:0] word;
    begin
      hit_write   = 1'b1;
      hit_new_dir = word;
    end
  endtask

  wire [DIR_W-1:0] dir_owner = {1'b1, source[2:0], requester_bit, hit_dir[YL2_DIR_DIRTY_BIT], 2'd0};
  wire [DIR_W-1:0] dir_shared = {
    1'b0, 3'd0, sharers | requester_bit, hit_dir[YL2_DIR_DIRTY_BIT], 2'd0
  };
  wire [DIR_W-1:0] dir_written = {1'b0, 3'd0, 8'd0, 1'b1, 2'd0};
  wire [DIR_W-1:0] dir_evicted = {
    owner_is_requester ? 1'b0 : owner_valid,
    owner_is_requester ? 3'd0 : owner,
    sharers & ~requester_bit,
    hit_dir[YL2_DIR_DIRTY_BIT] || (raw_opcode == YL2_OPC_EVICT_DIRTY && owner_is_requester),
    hit_dir[YL2_DIR_RRPV_LSB+:2]
  };

  wire allocating = (opcode == YL2_OPC_READ_SHARED) || (opcode == YL2_OPC_READ_UNIQUE) ||
      (opcode == YL2_OPC_UPGRADE) || (opcode == YL2_OPC_WRITE_UNCACHED) ||
      (opcode == YL2_OPC_ATOMIC) || (opcode == YL2_OPC_PREFETCH);
  wire read_request = (opcode == YL2_OPC_READ_SHARED) || (opcode == YL2_OPC_READ_UNIQUE) ||
      (opcode == YL2_OPC_UPGRADE);
  wire as_unique = (opcode == YL2_OPC_READ_UNIQUE) ||
      (opcode == YL2_OPC_UPGRADE && !requester_shares);

  always @(*) begin
    done_action_t3          = ACT_FREE;
    done_wait_t3            = WAIT_ENTRY;
    done_entry_t3           = 6'd0;
    done_ecc_t3             = 1'b0;
    tp_alloc_valid_t3       = 1'b0;
    tp_alloc_kind_t3        = KIND_MISS;
    tp_alloc_line_t3        = line;
    tp_alloc_way_t3         = t3_hit_way;
    tp_alloc_gnt_state_t3   = YL2_STATE_I;
    tp_alloc_gnt_data_t3    = 1'b0;
    tp_alloc_gnt_t3         = 1'b0;
    tp_alloc_credit_t3      = 1'b0;
    tp_alloc_dir_t3         = hit_dir;
    tp_alloc_snp_targets_t3 = 8'd0;
    tp_alloc_snp_opcode_t3  = YL2_SNP_INVALIDATE;
    tp_alloc_victim_t3      = 1'b0;
    tp_alloc_wb_t3          = 1'b0;
    tp_alloc_hold_t3        = 1'b0;
    tp_merge_valid_t3       = 1'b0;
    tp_merge_adopt_t3       = 1'b0;
    tp_release_valid_t3     = 1'b0;
    tp_wb_alloc_t3          = 1'b0;
    tp_wb_line_t3           = tp_alloc_victim_line_t3;
    tp_wb_array_t3          = 1'b0;
    tp_wb_wait_t3           = 1'b0;
    tp_wb_poison_t3         = 1'b0;
    row_repair_t3           = 1'b0;
    dreq_valid_t3           = 1'b0;
    dreq_op_t3              = DREQ_GRANT;
    dreq_way_t3             = t3_hit_way;
    dreq_line_t3            = line;
    svc_applied_t3          = 1'b0;
    grant_state_t3          = YL2_STATE_I;
    grant_error_t3          = 1'b0;
    gntn_valid_t3           = 1'b0;
    hit_write               = 1'b0;
    hit_new_dir             = hit_dir;
    age_write               = 1'b0;
    use_gntd                = 1'b0;
    use_gntn                = 1'b0;
    acted                   = 1'b0;
    served_hit              = 1'b0;
    prefetch_dropped        = 1'b0;

    if (!t3_valid) begin
      done_action_t3 = ACT_FREE;

    end else if (ecc_quiet) begin
      // an older lookup is already repairing this row
      done_action_t3 = ACT_REPLAY;

    end else if (ecc_cancel) begin
      row_repair_t3 = 1'b1;
      done_ecc_t3   = 1'b1;
      if (maint_ready) begin
        tp_alloc_valid_t3       = 1'b1;
        tp_alloc_kind_t3        = KIND_MAINT;
        tp_alloc_line_t3        = {maint_tag, set, line[YL2_BANK_W-1:0]};
        tp_alloc_way_t3         = maint_way;
        tp_alloc_dir_t3         = maint_dir;
        tp_alloc_snp_targets_t3 = 8'hff;
        tp_alloc_snp_opcode_t3  = YL2_SNP_INVALIDATE;
        tp_alloc_wb_t3          = 1'b1;
        tp_wb_alloc_t3          = 1'b1;
        tp_wb_line_t3           = {maint_tag, set, line[YL2_BANK_W-1:0]};
        tp_wb_array_t3          = 1'b1;
        tp_wb_wait_t3           = 1'b1;
        tp_wb_poison_t3         = 1'b1;
        dreq_valid_t3           = 1'b1;
        dreq_op_t3              = DREQ_VICTIM;
        dreq_way_t3             = maint_way;
        dreq_line_t3            = {maint_tag, set, line[YL2_BANK_W-1:0]};
      end
      if (maint_needed && !maint_ready) begin
        if (!ms_maint_free || ahead_maint) park(WAIT_ENTRY, YL2_MSHR_MAINT);
        else park(WAIT_WB, 6'd0);
      end else begin
        done_action_t3 = ACT_REPLAY;
      end

    end else if (t3_service && own_replay && own_way_lost) begin
      park(WAIT_ENTRY, YL2_MSHR_MAINT);

    end else if (t3_service) begin
      svc_applied_t3 = 1'b1;
      done_action_t3 = svc_action_t3;
      done_wait_t3   = svc_wait_t3;
      done_entry_t3  = svc_entry_t3;
      acted          = svc_acted_t3;
      if (svc_alloc_t3) begin
        tp_alloc_valid_t3       = 1'b1;
        tp_alloc_kind_t3        = KIND_MAINT;
        tp_alloc_line_t3        = svc_line_t3;
        tp_alloc_way_t3         = svc_way_t3;
        tp_alloc_dir_t3         = svc_dir_t3;
        tp_alloc_gnt_state_t3   = svc_keep_t3 ? YL2_STATE_S : YL2_STATE_I;
        tp_alloc_snp_targets_t3 = svc_targets_t3;
        tp_alloc_snp_opcode_t3  = svc_snoop_t3;
        tp_alloc_wb_t3          = svc_wb_t3;
        tp_alloc_hold_t3        = svc_keep_t3;
      end
      tp_wb_alloc_t3 = svc_wb_t3;
      tp_wb_line_t3  = svc_line_t3;
      tp_wb_array_t3 = svc_wb_array_t3;
      tp_wb_wait_t3  = svc_wb_wait_t3;
      dreq_valid_t3  = svc_dreq_t3;
      dreq_op_t3     = svc_dreq_op_t3;
      dreq_way_t3    = svc_way_t3;
      dreq_line_t3   = svc_line_t3;

    end else if (raw_opcode == YL2_OPC_ATOMIC && AMO_EN == 0 && !t3_evict) begin
      grant_dataless(YL2_STATE_I);
      grant_error_t3 = 1'b1;

    end else if (t3_evict) begin
      if (line_held_t3) begin
        park(WAIT_ENTRY, held_idx);
      end else begin
        grant_dataless(YL2_STATE_I);
        if (t3_hit && (requester_shares || owner_is_requester)) begin
          new_dir(dir_evicted);
          acted = 1'b1;
          if (raw_opcode == YL2_OPC_EVICT_DIRTY && owner_is_requester) begin
            dreq_valid_t3 = 1'b1;
            dreq_op_t3    = DREQ_WRITE;
          end
        end
      end

    end else if (opcode > YL2_OPC_PREFETCH) begin
      done_action_t3 = ACT_FREE;

    end else if (line_held_t3) begin
      if (opcode == YL2_OPC_PREFETCH) begin
        done_action_t3   = ACT_FREE;
        prefetch_dropped = 1'b1;
      end else if (mergeable && t3_cam_adopt && read_request) begin
        // the entry of a prefetch takes the read as its own, so the request leaves the queue
        tp_merge_valid_t3 = 1'b1;
        tp_merge_adopt_t3 = 1'b1;
      end else if (mergeable) begin
        tp_merge_valid_t3 = 1'b1;
        park(WAIT_ENTRY, t3_cam_idx);
      end else begin
        park(WAIT_ENTRY, held_idx);
      end

    end else if (own_replay && (!t3_hit || own_way_lost)) begin
      // the way was taken out of use or lost its state while held, so the request starts again
      park(WAIT_ENTRY, t3_cam_idx);

    end else if (t3_hit) begin
      served_hit = 1'b1;
      case (opcode)
        YL2_OPC_READ_SHARED: begin
          if (owner_is_other) begin
            transaction(owner_bit, YL2_SNP_DOWNGRADE, YL2_STATE_S, 1'b1, 1'b1);
          end else if (others == 8'd0) begin
            grant_data(YL2_STATE_E);
            new_dir(dir_owner);
          end else begin
            grant_data(YL2_STATE_S);
            new_dir(dir_shared);
          end
        end
        YL2_OPC_READ_UNIQUE, YL2_OPC_UPGRADE: begin
          if (as_unique) begin
            if (others != 8'd0) begin
              transaction(others, YL2_SNP_INVALIDATE, YL2_STATE_E, 1'b1, 1'b1);
            end else begin
              grant_data(YL2_STATE_E);
              new_dir(dir_owner);
            end
          end else if (others != 8'd0) begin
            transaction(others, YL2_SNP_INVALIDATE, YL2_STATE_E, 1'b0, 1'b1);
          end else begin
            grant_dataless(YL2_STATE_E);
            new_dir(dir_owner);
            acted = 1'b1;
          end
        end
        YL2_OPC_READ_UNCACHED: begin
          if (owner_valid) begin
            transaction(owner_bit, YL2_SNP_DOWNGRADE, YL2_STATE_I, 1'b1, 1'b1);
          end else begin
            grant_data(YL2_STATE_I);
          end
        end
        YL2_OPC_WRITE_UNCACHED: begin
          if (sharers != 8'd0 || owner_valid) begin
            transaction(sharers | (owner_valid ? owner_bit : 8'd0), YL2_SNP_INVALIDATE, YL2_STATE_I,
                        1'b0, 1'b0);
          end else begin
            dreq_valid_t3 = 1'b1;
            dreq_op_t3    = DREQ_WRITE;
            grant_dataless(YL2_STATE_I);
            new_dir(dir_written);
            acted = 1'b1;
          end
        end
        YL2_OPC_ATOMIC: begin
          if (sharers != 8'd0 || owner_valid) begin
            transaction(sharers | (owner_valid ? owner_bit : 8'd0), YL2_SNP_INVALIDATE, YL2_STATE_I,
                        1'b0, 1'b0);
          end else begin
            grant_data(YL2_STATE_I);
            dreq_op_t3 = DREQ_ATOMIC;
            new_dir(dir_written);
          end
        end
        YL2_OPC_PREFETCH: begin
          done_action_t3   = ACT_FREE;
          prefetch_dropped = 1'b1;
        end
        default: done_action_t3 = ACT_FREE;
      endcase

    end else if (opcode == YL2_OPC_READ_UNCACHED) begin
      if (t3_flush_lock) begin
        park(WAIT_SET, 6'd0);
      end else if (!entry_free) begin
        park(WAIT_ANY, 6'd0);
      end else begin
        tp_alloc_valid_t3     = 1'b1;
        tp_alloc_kind_t3      = KIND_UNCACHED;
        tp_alloc_way_t3       = 4'd0;
        tp_alloc_dir_t3       = DIR_ZERO;
        tp_alloc_gnt_state_t3 = YL2_STATE_I;
        tp_alloc_gnt_data_t3  = 1'b1;
        tp_alloc_gnt_t3       = 1'b1;
        tp_alloc_credit_t3    = 1'b1;
        use_gntd              = 1'b1;
        acted                 = 1'b1;
      end

    end else if (allocating) begin
      if (t3_flush_lock) begin
        park(WAIT_SET, 6'd0);
      end else if (!entry_free) begin
        park(WAIT_ANY, 6'd0);
      end else if (!victim_found) begin
        park(WAIT_SET, 6'd0);
      end else if (victim_needs_wb && (!mm_wb_avail || flush_wb_claim || mnt_wb_claim)) begin
        park(WAIT_WB, 6'd0);
      end else begin
        tp_alloc_valid_t3     = 1'b1;
        tp_alloc_kind_t3      = KIND_MISS;
        tp_alloc_way_t3       = victim_way;
        tp_alloc_dir_t3       = DIR_ZERO;
        tp_alloc_gnt_state_t3 = YL2_STATE_E;
        tp_alloc_gnt_data_t3  = read_request;
        tp_alloc_gnt_t3       = read_request;
        tp_alloc_victim_t3    = victim_valid;
        tp_alloc_wb_t3        = victim_needs_wb;
        tp_wb_alloc_t3        = victim_needs_wb;
        tp_wb_array_t3        = victim_dirty;
        tp_wb_wait_t3         = victim_owned;
        age_write             = 1'b1;
        acted                 = 1'b1;
        if (victim_valid && victim_dirty) begin
          dreq_valid_t3 = 1'b1;
          dreq_op_t3    = DREQ_VICTIM;
          dreq_way_t3   = victim_way;
          dreq_line_t3  = tp_alloc_victim_line_t3;
        end
        if (opcode == YL2_OPC_WRITE_UNCACHED || opcode == YL2_OPC_ATOMIC) begin
          hold_credit();
          park(WAIT_ENTRY, ms_alloc_idx);
        end
      end

    end else begin
      done_action_t3 = ACT_FREE;
    end

    // The requester's replay releases its entry once served. One that would
    // park on the entry releases it too and waits for the retirement, because
    // the entry would wait for it forever.
    if (own_replay) begin
      tp_release_valid_t3 = (done_action_t3 == ACT_FREE) ||
          (done_action_t3 == ACT_PARK && done_wait_t3 == WAIT_ENTRY && done_entry_t3 == t3_cam_idx);
    end

    // a wake event between T2 and now is not seen by the parked list
    if (done_action_t3 == ACT_PARK && !tp_alloc_valid_t3) begin
      case (done_wait_t3)
        WAIT_ENTRY: begin
          if ((t3_cam_hit && done_entry_t3 == t3_cam_idx && cam_retired) ||
              (done_entry_t3 == YL2_MSHR_MAINT && t3_race_maint) ||
              (ms_retire_valid && ms_retire_idx == done_entry_t3) ||
              (ms_held_valid && ms_held_idx == done_entry_t3)) begin
            done_action_t3    = ACT_REPLAY;
            tp_merge_valid_t3 = 1'b0;
          end
        end
        WAIT_ANY: if (t3_race_any || ms_retire_valid) done_action_t3 = ACT_REPLAY;
        WAIT_SET:
        if (t3_race_set || (ms_retire_valid && ms_retire_set == set)) done_action_t3 = ACT_REPLAY;
        default: if (t3_race_wb || mm_wb_freed) done_action_t3 = ACT_REPLAY;
      endcase
    end
  end

  // events
  wire request_lookup = t3_valid && !t3_service;
  wire read_opcode = (opcode == YL2_OPC_READ_SHARED) || (opcode == YL2_OPC_READ_UNIQUE) ||
      (opcode == YL2_OPC_READ_UNCACHED);
  wire miss_alloc = tp_alloc_valid_t3 && (tp_alloc_kind_t3 == KIND_MISS || tp_alloc_kind_t3 == KIND_UNCACHED);
  wire row_counted = t3_valid && !ecc_stale;
  wire victim_held = victim_valid && (victim_dir[YL2_DIR_SHARERS_LSB+:YL2_CORES] != 8'd0 || victim_owned);

  assign event_t3[YL2_EVT_READ_HIT] = request_lookup && served_hit && acted && read_opcode;
  assign event_t3[YL2_EVT_MISS] = miss_alloc;
  assign event_t3[YL2_EVT_L1_EVICT] = request_lookup && t3_evict && gntn_valid_t3;
  assign event_t3[YL2_EVT_WRITEBACK] = 1'b0;
  assign event_t3[YL2_EVT_SNOOP] = 1'b0;
  assign event_t3[YL2_EVT_BACK_INVAL] = miss_alloc && tp_alloc_kind_t3 == KIND_MISS && victim_held;
  assign event_t3[YL2_EVT_PARK] = request_lookup && done_action_t3 == ACT_PARK;
  assign event_t3[YL2_EVT_PREF_ISSUED] = miss_alloc && opcode == YL2_OPC_PREFETCH;
  assign event_t3[YL2_EVT_PREF_DROPPED] = request_lookup && prefetch_dropped;
  assign event_t3[YL2_EVT_TAG_CORR] = row_counted && (tag_err_single != 16'd0);
  assign event_t3[YL2_EVT_TAG_UNCORR] = row_counted && (tag_err_double != 16'd0);
  assign event_t3[YL2_EVT_STATE_CORR] = row_counted && (state_err_single != 16'd0);
  assign event_t3[YL2_EVT_STATE_UNCORR] = row_counted && (state_double != 16'd0);
  assign event_t3[YL2_EVT_DATA_CORR] = 1'b0;
  assign event_t3[YL2_EVT_DATA_UNCORR] = 1'b0;

  // a replay that releases its held entry unserved returns the entry's credit
  wire owner_unserved = own_replay && own_request && tp_release_valid_t3 && !use_gntd && !use_gntn;
  assign return_gntd_t3 = t3_valid && ((t3_took_gntd && !use_gntd) ||
      (owner_unserved && raw_opcode == YL2_OPC_ATOMIC));
  assign return_gntn_t3 = t3_valid && ((t3_took_gntn && !use_gntn) ||
      (owner_unserved && raw_opcode == YL2_OPC_WRITE_UNCACHED));

  // a slot that parks on its own held allocation replays as its requester until it releases it
  assign done_owner_t3 = t3_valid && !t3_service &&
      ((tp_alloc_valid_t3 && tp_alloc_hold_t3) || (t3_owner && !tp_release_valid_t3));
  assign acted_t3 = acted;

  // row write
  wire correct_row = ecc_cancel || ecc_continue;
  wire [WAYS-1:0] hit_state_mask = (hit_write && hit_new_dir != hit_dir) ? t3_hit_onehot : 16'd0;
  wire [WAYS-1:0] age_state_mask = age_write ? (age_mask & ~victim_onehot & ~t3_set_ways) : 16'd0;
  wire [WAYS-1:0] fix_tag_mask = correct_row ? repair_tag_mask : 16'd0;
  wire [WAYS-1:0] fix_state_mask = correct_row ? repair_state_mask : 16'd0;

  wire [WAYS-1:0] svc_drop_mask = svc_applied_t3 ? svc_drop_t3 : 16'd0;
  wire [WAYS-1:0] svc_clean_mask = svc_applied_t3 ? svc_clean_t3 : 16'd0;

  assign row_tag_mask_t3 = fix_tag_mask | svc_drop_mask;
  assign row_state_mask_t3 = fix_state_mask | hit_state_mask | age_state_mask | svc_drop_mask |
      svc_clean_mask;
  assign row_oos_mask_t3 = ecc_cancel ? oos_set : 16'd0;
  assign row_write_t3 = (row_tag_mask_t3 != 16'd0) || (row_state_mask_t3 != 16'd0) ||
      (row_oos_mask_t3 != 16'd0);

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_write
      wire [DIR_W-1:0] word = row_state[way*DIR_W+:DIR_W];
      wire wipe = tag_err_double[way] || svc_drop_mask[way];
      assign row_tag_data_t3[way*TAG_DATA_W+:TAG_DATA_W] = wipe ? {TAG_DATA_W{1'b0}} :
          row_tag[way*TAG_DATA_W+:TAG_DATA_W];
      assign row_state_data_t3[way*DIR_W+:DIR_W] =
          (wipe || (state_double[way] && !lost_state[way])) ? DIR_ZERO :
          hit_state_mask[way] ? hit_new_dir :
          svc_clean_mask[way] ? svc_dir_t3 :
          age_state_mask[way] ? {word[DIR_W-1:2], age_rrpv[2*way+:2]} : word;
    end
  endgenerate

  // error report, one per lookup
  always @(*) begin
    err_valid_t3 = (ecc_cancel && !(maint_needed && !maint_ready)) || ecc_continue;
    err_kind_t3 = err_fatal ? ERR_TAG_FATAL : ERR_TAG_CORRECTED;
    err_way_t3 = t3_err_way;
    err_syndrome_t3 = t3_err_syndrome;
    err_addr_t3 = {
      row_tag[t3_err_way*TAG_DATA_W+:TAG_W], set, line[YL2_BANK_W-1:0], {YL2_OFFSET_W{1'b0}}
    };
  end

endmodule
