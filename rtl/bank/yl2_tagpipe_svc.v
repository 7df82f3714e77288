module yl2_tagpipe_svc #(
    parameter SETS = 512,
    parameter BANK = 0
) (
    input clk,
    input rst_n,
    input dir_init_done,

    // register side
    input                         cs_mnt_valid,
    output                        bk_mnt_ready,
    input      [             2:0] cs_mnt_op,
    input                         cs_mnt_by_way,
    input      [            47:0] cs_mnt_addr,
    input      [$clog2(SETS)-1:0] cs_mnt_set,
    input      [             3:0] cs_mnt_way,
    output reg                    bk_mnt_done,
    input                         cs_flush_start,
    output reg                    bk_flush_done,
    input                         cs_scrub_tick,

    // lookup request at T0
    output        svc_valid_t0,
    output        svc_force_t0,
    input         svc_pick_t0,
    output [41:0] svc_line_t0,
    output [ 1:0] svc_kind_t0,
    output [ 1:0] svc_op_t0,
    output        svc_ecc_replayed_t0,

    // lookup in T3
    input                            t3_service,
    input [                     1:0] t3_svc_kind,
    input [                     1:0] t3_svc_op,
    input [                    41:0] t3_line,
    input [16*(41-$clog2(SETS))-1:0] row_tag,
    input [               16*15-1:0] row_state,
    input [                    15:0] row_oos,
    input [                    15:0] t3_reserved,
    input                            t3_hit,
    input [                     3:0] t3_hit_way,
    input                            t3_line_held,
    input [                     5:0] t3_held_idx,
    input                            maint_free_t3,
    input                            mm_wb_avail,
    input [                     4:0] mm_wb_free_idx,

    // decision for the lookup
    output reg [ 1:0] svc_action_t3,
    output reg [ 1:0] svc_wait_t3,
    output reg [ 5:0] svc_entry_t3,
    output reg        svc_acted_t3,
    output reg        svc_alloc_t3,
    output reg [ 3:0] svc_way_t3,
    output reg [41:0] svc_line_t3,
    output reg [14:0] svc_dir_t3,
    output reg        svc_keep_t3,
    output reg [ 7:0] svc_targets_t3,
    output reg        svc_snoop_t3,
    output reg        svc_wb_t3,
    output reg        svc_wb_array_t3,
    output reg        svc_wb_wait_t3,
    output reg        svc_dreq_t3,
    output reg [ 2:0] svc_dreq_op_t3,
    output reg [15:0] svc_drop_t3,
    output reg [15:0] svc_clean_t3,

    // final outcome of the lookup
    input       svc_applied_t3,
    input [1:0] done_action_t3,
    input [1:0] done_wait_t3,
    input [5:0] done_entry_t3,
    input       done_ecc_t3,
    input       tp_wb_alloc_t3,
    input       tp_release_valid_t3,

    // wake events
    input                    ms_retire_valid,
    input [             5:0] ms_retire_idx,
    input [$clog2(SETS)-1:0] ms_retire_set,
    input                    ms_held_valid,
    input [             5:0] ms_held_idx,
    input                    mm_wb_freed,
    input [             4:0] mm_wb_freed_idx,

    // hold on requests while the flush walk is on a set
    output                        flush_lock_t3,
    output reg                    flush_wb_claim,
    output reg                    flush_wb_release,
    output reg                    mnt_wb_claim,
    output reg                    mnt_wb_release,
    output reg                    svc_set_left_valid,
    output reg [$clog2(SETS)-1:0] svc_set_left,

    // for the checker
    output                    flush_walking,
    output                    flush_parked,
    output [$clog2(SETS)-1:0] flush_walk_set,
    output                    scrub_walking,
    output                    scrub_parked,
    output [$clog2(SETS)-1:0] scrub_walk_set,
    output                    walk_outcome_t3,
    output                    walk_progress_t3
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
  localparam [YL2_BANK_W-1:0] BANK_BITS = BANK;
  localparam integer LAST_SET_NUMBER = SETS - 1;
  localparam [SW-1:0] LAST_SET = LAST_SET_NUMBER[SW-1:0];
  localparam [SW-1:0] SET_ONE = 1;
  localparam FORCE_AFTER = 15;
  localparam [3:0] DUE_MAX = 4'd15;

  localparam [1:0] PH_READY = 2'd0;
  localparam [1:0] PH_PIPE = 2'd1;
  localparam [1:0] PH_PARKED = 2'd2;
  localparam [1:0] PH_DRAIN = 2'd3;

  function automatic wake_of;
    input [1:0] kind;
    input [5:0] entry;
    input [SW-1:0] set;
    input retire_valid;
    input [5:0] retire_idx;
    input [SW-1:0] retire_set;
    input held_valid;
    input [5:0] held_idx;
    input wb_freed;
    begin
      case (kind)
        WAIT_ENTRY:
        wake_of = (retire_valid && (retire_idx == entry)) || (held_valid && (held_idx == entry));
        WAIT_ANY: wake_of = retire_valid;
        WAIT_SET: wake_of = retire_valid && (retire_set == set);
        default: wake_of = wb_freed;
      endcase
    end
  endfunction

  // maintenance operation
  reg             mnt_busy;
  reg  [     1:0] mnt_phase;
  reg             mnt_by_way;
  reg  [     1:0] mnt_op;
  reg  [    41:0] mnt_line;
  reg  [     3:0] mnt_way;
  reg  [     1:0] mnt_wait;
  reg  [     5:0] mnt_entry;
  reg             mnt_ecc;
  reg             mnt_wb_pending;
  reg  [     4:0] mnt_wb_idx;
  reg             mnt_entry_pending;
  wire [  SW-1:0] mnt_set = mnt_line[YL2_BANK_W+:SW];

  // flush walk
  reg             flush_active;
  reg  [     1:0] flush_phase;
  reg  [  SW-1:0] flush_set;
  reg  [WAYS-1:0] flush_ways;
  reg  [     1:0] flush_wait;
  reg  [     5:0] flush_entry;
  reg             flush_ecc;
  reg             flush_entry_pending;
  reg  [YL2_WB_ENTRIES-1:0] flush_wb_pending;

  // patrol scrub
  reg             scrub_active;
  reg  [     1:0] scrub_phase;
  reg  [  SW-1:0] scrub_set;
  reg  [WAYS-1:0] scrub_ways;
  reg  [     1:0] scrub_wait;
  reg  [     5:0] scrub_entry;
  reg             scrub_ecc;
  reg  [     3:0] scrub_due;

  // writeback entries in use, for the flush drain
  reg  [YL2_WB_ENTRIES-1:0] wb_busy;
  wire [YL2_WB_ENTRIES-1:0] wb_one = {{YL2_WB_ENTRIES - 1{1'b0}}, 1'b1};
  wire [YL2_WB_ENTRIES-1:0] wb_alloc_bit = tp_wb_alloc_t3 ? (wb_one << mm_wb_free_idx) : {YL2_WB_ENTRIES{1'b0}};
  wire [YL2_WB_ENTRIES-1:0] wb_freed_bit = mm_wb_freed ? (wb_one << mm_wb_freed_idx) : {YL2_WB_ENTRIES{1'b0}};

  // T0 choice, maintenance first
  wire            mnt_want = mnt_busy && (mnt_phase == PH_READY);
  wire            flush_want = flush_active && (flush_phase == PH_READY);
  wire            scrub_want = scrub_active && (scrub_phase == PH_READY);
  reg  [     3:0] wait_count;
  reg             scrub_turn;

  // the two walks take turns when both want T0
  wire            flush_first = flush_want && !(scrub_want && scrub_turn);

  // the walks take T0 ahead of the queue after one cycle, maintenance after fifteen
  // unless it holds the writeback claim
  wire            force_due = (mnt_want && !mnt_wb_claim) ? (wait_count == FORCE_AFTER[3:0]) :
      (wait_count != 4'd0);

  assign svc_valid_t0 = dir_init_done && (mnt_want || flush_want || scrub_want);
  assign svc_force_t0 = svc_valid_t0 && force_due;
  assign svc_line_t0 = mnt_want ? mnt_line :
      flush_first ? {{TAG_W{1'b0}}, flush_set, BANK_BITS} : {{TAG_W{1'b0}}, scrub_set, BANK_BITS};
  assign svc_kind_t0 = mnt_want ? (mnt_by_way ? SVC_MNT_WAY : SVC_MNT_ADDR) :
      flush_first ? SVC_FLUSH : SVC_SCRUB;
  assign svc_op_t0 = mnt_op;
  assign svc_ecc_replayed_t0 = mnt_want ? mnt_ecc : flush_first ? flush_ecc : scrub_ecc;
  assign bk_mnt_ready = dir_init_done && !mnt_busy;

  wire pick_mnt = svc_pick_t0 && mnt_want;
  wire [YL2_OFFSET_W-1:0] unused_mnt_offset = cs_mnt_addr[YL2_OFFSET_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= 4'd0;
    end else if (svc_valid_t0 && !svc_pick_t0) begin
      if (wait_count != FORCE_AFTER[3:0]) wait_count <= wait_count + 4'd1;
    end else begin
      wait_count <= 4'd0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_turn <= 1'b0;
    end else if (svc_pick_t0 && !mnt_want) begin
      scrub_turn <= flush_first;
    end
  end

  // row of the lookup
  wire [  SW-1:0] set_t3 = t3_line[YL2_BANK_W+:SW];
  wire [WAYS-1:0] way_valid;
  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      assign way_valid[way] = row_tag[way*TAG_DATA_W+TAG_W];
    end
  endgenerate

  // a walk lookup counts only for the set its walk is on
  wire flush_current = flush_active && (flush_phase != PH_DRAIN) && (set_t3 == flush_set);
  wire scrub_current = scrub_active && (set_t3 == scrub_set);
  wire mnt_current = mnt_busy && (mnt_phase == PH_PIPE);
  wire walk_flush = (t3_svc_kind == SVC_FLUSH);
  wire [WAYS-1:0] walk_done = walk_flush ? flush_ways : scrub_ways;
  wire [WAYS-1:0] walk_left = way_valid & ~row_oos & ~walk_done;
  wire [WAYS-1:0] walk_free = walk_left & ~t3_reserved;
  wire [WAYS-1:0] walk_onehot = lowest_set(walk_free);
  wire [3:0] walk_way = onehot_way(walk_onehot);

  // the way acted on and its directory word
  wire by_address = (t3_svc_kind == SVC_MNT_ADDR);
  wire [3:0] target_way = by_address ? t3_hit_way : (t3_svc_kind == SVC_MNT_WAY) ? mnt_way : walk_way;
  wire [TAG_W-1:0] target_tag = row_tag[target_way*TAG_DATA_W+:TAG_W];
  wire [41:0] target_line = by_address ? t3_line : {target_tag, set_t3, BANK_BITS};
  wire [DIR_W-1:0] target_dir = row_state[target_way*DIR_W+:DIR_W];
  wire [7:0] target_sharers = target_dir[YL2_DIR_SHARERS_LSB+:YL2_CORES];
  wire target_owned = target_dir[YL2_DIR_OWNER_VALID_BIT];
  wire [7:0] target_owner = 8'd1 << target_dir[YL2_DIR_OWNER_LSB+:YL2_CORE_W];
  wire [7:0] target_holders = target_sharers | (target_owned ? target_owner : 8'd0);
  wire target_dirty = target_dir[YL2_DIR_DIRTY_BIT];
  wire [WAYS-1:0] target_onehot = 16'd1 << target_way;
  wire [1:0] target_op = walk_flush ? YL2_MOP_CLEAN_INVALIDATE[1:0] : t3_svc_op;

  // outcome of the lookup for its client
  reg stale;
  reg finish;
  reg convert;
  reg set_end;
  reg [WAYS-1:0] way_done;

  task automatic park;
    input [1:0] kind;
    input [5:0] entry;
    begin
      svc_action_t3 = ACT_PARK;
      svc_wait_t3   = kind;
      svc_entry_t3  = entry;
    end
  endtask

  // clean, invalidate or both on the target way
  task automatic operate;
    reg need_entry;
    reg need_wb;
    begin
      need_entry = 1'b0;
      need_wb    = 1'b0;
      case (target_op)
        YL2_MOP_CLEAN[1:0]: begin
          need_entry = target_owned;
          need_wb    = !target_owned && target_dirty;
        end
        YL2_MOP_INVALIDATE[1:0]: begin
          need_entry = target_holders != 8'd0;
        end
        YL2_MOP_CLEAN_INVALIDATE[1:0]: begin
          need_entry = target_holders != 8'd0;
          need_wb    = (target_holders != 8'd0) || target_dirty;
        end
        default: ;
      endcase

      if (need_entry && !maint_free_t3) begin
        park(WAIT_ENTRY, YL2_MSHR_MAINT);
      end else if (need_wb && (!mm_wb_avail || (walk_flush && mnt_wb_claim))) begin
        park(WAIT_WB, 6'd0);
      end else begin
        svc_acted_t3 = 1'b1;
        way_done     = target_onehot;
        if (need_wb) begin
          svc_wb_t3       = 1'b1;
          svc_wb_array_t3 = target_dirty;
          svc_wb_wait_t3  = need_entry;
          svc_dreq_t3     = target_dirty;
          svc_dreq_op_t3  = DREQ_VICTIM;
        end
        if (need_entry) begin
          svc_alloc_t3 = 1'b1;
          svc_dir_t3 = target_dir;
          svc_keep_t3 = (target_op == YL2_MOP_CLEAN[1:0]);
          svc_targets_t3 = (target_op == YL2_MOP_CLEAN[1:0]) ? target_owner : target_holders;
          svc_snoop_t3 = (target_op == YL2_MOP_CLEAN[1:0]) ? YL2_SNP_DOWNGRADE : YL2_SNP_INVALIDATE;
          // the owner's data goes to the array, and a second lookup writes the line back
          if (target_op == YL2_MOP_CLEAN[1:0]) park(WAIT_ENTRY, YL2_MSHR_MAINT);
        end else if (target_op == YL2_MOP_CLEAN[1:0]) begin
          if (target_dirty) svc_clean_t3 = target_onehot;
        end else if (target_op != 2'd0) begin
          svc_drop_t3 = target_onehot;
        end
      end
    end
  endtask

  always @(*) begin
    svc_action_t3 = ACT_REPLAY;
    svc_wait_t3 = WAIT_ENTRY;
    svc_entry_t3 = 6'd0;
    svc_acted_t3 = 1'b0;
    svc_alloc_t3 = 1'b0;
    svc_way_t3 = target_way;
    svc_line_t3 = target_line;
    svc_dir_t3 = {target_dir[DIR_W-1:YL2_DIR_DIRTY_BIT+1], 1'b0, target_dir[YL2_DIR_DIRTY_BIT-1:0]};
    svc_keep_t3 = 1'b0;
    svc_targets_t3 = 8'd0;
    svc_snoop_t3 = YL2_SNP_INVALIDATE;
    svc_wb_t3 = 1'b0;
    svc_wb_array_t3 = 1'b0;
    svc_wb_wait_t3 = 1'b0;
    svc_dreq_t3 = 1'b0;
    svc_dreq_op_t3 = DREQ_VICTIM;
    svc_drop_t3 = 16'd0;
    svc_clean_t3 = 16'd0;
    stale = 1'b0;
    finish = 1'b0;
    convert = 1'b0;
    set_end = 1'b0;
    way_done = 16'd0;

    case (t3_svc_kind)
      SVC_MNT_WAY: begin
        if (!mnt_current) begin
          stale = 1'b1;
        end else if (way_valid[mnt_way] && !row_oos[mnt_way]) begin
          convert = 1'b1;
        end else begin
          finish = 1'b1;
          svc_action_t3 = ACT_FREE;
        end
      end

      SVC_MNT_ADDR: begin
        if (!mnt_current) begin
          stale = 1'b1;
        end else if (t3_line_held) begin
          park(WAIT_ENTRY, t3_held_idx);
        end else if (!t3_hit) begin
          finish = 1'b1;
          svc_action_t3 = ACT_FREE;
        end else begin
          operate();
          if (svc_action_t3 != ACT_PARK) begin
            finish = 1'b1;
            svc_action_t3 = ACT_FREE;
          end
        end
      end

      default: begin
        if (walk_flush ? !flush_current : !scrub_current) begin
          stale = 1'b1;
        end else if (walk_free == 16'd0) begin
          // ways an entry holds are waited for by the flush and skipped by the scrub
          if (walk_flush && walk_left != 16'd0) park(WAIT_SET, 6'd0);
          else set_end = 1'b1;
        end else if (walk_flush) begin
          operate();
          if (svc_acted_t3 && walk_left == walk_onehot) set_end = 1'b1;
        end else begin
          way_done       = walk_onehot;
          svc_dreq_t3    = 1'b1;
          svc_dreq_op_t3 = DREQ_SCRUB;
          if (walk_free == walk_onehot) set_end = 1'b1;
        end
      end
    endcase
  end

  // client state
  wire outcome = t3_service && !stale;
  wire outcome_mnt = outcome && (t3_svc_kind == SVC_MNT_ADDR || t3_svc_kind == SVC_MNT_WAY);
  wire outcome_flush = outcome && (t3_svc_kind == SVC_FLUSH);
  wire outcome_scrub = outcome && (t3_svc_kind == SVC_SCRUB);
  wire parked = done_action_t3 == ACT_PARK;
  wire [YL2_WB_ENTRIES-1:0] wb_busy_next = (wb_busy | wb_alloc_bit) & ~wb_freed_bit;
  wire flush_leaves = outcome_flush && svc_applied_t3 && set_end;
  wire scrub_ends = outcome_scrub && svc_applied_t3 && set_end;

  // a starting set takes this cycle's tick first, otherwise a carried one
  wire scrub_start = (!scrub_active || scrub_ends) && (cs_scrub_tick || scrub_due != 4'd0);
  wire due_add = cs_scrub_tick && !scrub_start && (scrub_due != DUE_MAX);
  wire due_take = scrub_start && !cs_scrub_tick;

  // requests of the walk's set
  assign flush_walking = flush_active && (flush_phase != PH_DRAIN);
  assign flush_parked = flush_walking && (flush_phase == PH_PARKED);
  assign flush_walk_set = flush_set;
  assign flush_lock_t3 = flush_walking && (set_t3 == flush_set);
  assign scrub_walking = scrub_active;
  assign scrub_parked = scrub_active && (scrub_phase == PH_PARKED);
  assign scrub_walk_set = scrub_set;
  assign walk_outcome_t3 = outcome_flush || outcome_scrub;
  assign walk_progress_t3 = svc_applied_t3 && (set_end || way_done != 16'd0);

  // A park turned into a replay by an event during the lookup repeats the
  // lookup, and so does an ECC replay. Both keep the claim, because the
  // requests woken by a freed entry would otherwise take it first.
  wire wb_parked = parked && (done_wait_t3 == WAIT_WB);
  wire repeated = (done_action_t3 == ACT_REPLAY) && (!svc_applied_t3 || svc_action_t3 == ACT_PARK);

  // the next freed writeback entry goes to maintenance parked on one, then to the walk
  wire claim_next = (!flush_walking || flush_leaves) ? 1'b0 :
      (outcome_flush && !repeated) ? wb_parked : flush_wb_claim;

  // A maintenance lookup that decided to wait for a writeback entry claims
  // the next one even when an entry freed during the lookup turned the park
  // into a replay, because requests woken by that free would take it first.
  wire mnt_wb_decided = (svc_action_t3 == ACT_PARK) && (svc_wait_t3 == WAIT_WB);
  wire mnt_claim_next = !mnt_busy ? 1'b0 :
      !outcome_mnt ? mnt_wb_claim :
      (wb_parked || (repeated && mnt_wb_decided)) ? 1'b1 :
      repeated ? mnt_wb_claim : 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_mnt_done         <= 1'b0;
      bk_flush_done       <= 1'b0;
      mnt_busy            <= 1'b0;
      mnt_phase           <= PH_READY;
      mnt_by_way          <= 1'b0;
      mnt_op              <= 2'd0;
      mnt_line            <= 42'd0;
      mnt_way             <= 4'd0;
      mnt_wait            <= WAIT_ENTRY;
      mnt_entry           <= 6'd0;
      mnt_ecc             <= 1'b0;
      mnt_wb_pending      <= 1'b0;
      mnt_wb_idx          <= 5'd0;
      mnt_entry_pending   <= 1'b0;
      flush_active        <= 1'b0;
      flush_phase         <= PH_READY;
      flush_set           <= {SW{1'b0}};
      flush_ways          <= 16'd0;
      flush_wait          <= WAIT_ENTRY;
      flush_entry         <= 6'd0;
      flush_ecc           <= 1'b0;
      flush_entry_pending <= 1'b0;
      flush_wb_pending    <= {YL2_WB_ENTRIES{1'b0}};
      scrub_active        <= 1'b0;
      scrub_phase         <= PH_READY;
      scrub_set           <= {SW{1'b0}};
      scrub_ways          <= 16'd0;
      scrub_wait          <= WAIT_ENTRY;
      scrub_entry         <= 6'd0;
      scrub_ecc           <= 1'b0;
      scrub_due           <= 4'd0;
      wb_busy             <= {YL2_WB_ENTRIES{1'b0}};
      flush_wb_claim      <= 1'b0;
      flush_wb_release    <= 1'b0;
      mnt_wb_claim        <= 1'b0;
      mnt_wb_release      <= 1'b0;
      svc_set_left_valid  <= 1'b0;
      svc_set_left        <= {SW{1'b0}};
    end else begin
      bk_mnt_done        <= 1'b0;
      bk_flush_done      <= 1'b0;
      wb_busy            <= wb_busy_next;

      // wakes the requests that the walk held in its set
      svc_set_left_valid <= flush_leaves;
      svc_set_left       <= flush_set;

      // Requests held for the claim park on the writeback wake event. A claim
      // can end without the walk taking an entry, so its end wakes them too.
      flush_wb_claim     <= claim_next;
      flush_wb_release   <= flush_wb_claim && !claim_next;
      mnt_wb_claim       <= mnt_claim_next;
      mnt_wb_release     <= mnt_wb_claim && !mnt_claim_next;

      // maintenance
      if (cs_mnt_valid && bk_mnt_ready) begin
        mnt_busy <= 1'b1;
        mnt_phase <= PH_READY;
        mnt_by_way <= cs_mnt_by_way;
        mnt_op <= cs_mnt_op[2] ? 2'd0 : cs_mnt_op[1:0];
        mnt_line          <= cs_mnt_by_way ? {{TAG_W{1'b0}}, cs_mnt_set, BANK_BITS} :
            cs_mnt_addr[YL2_ADDR_W-1:YL2_OFFSET_W];
        mnt_way <= cs_mnt_way;
        mnt_ecc <= 1'b0;
        mnt_wb_pending <= 1'b0;
        mnt_entry_pending <= 1'b0;
      end else if (mnt_busy) begin
        if (pick_mnt) mnt_phase <= PH_PIPE;

        if (mnt_phase == PH_PARKED && wake_of(
                mnt_wait,
                mnt_entry,
                mnt_set,
                ms_retire_valid,
                ms_retire_idx,
                ms_retire_set,
                ms_held_valid,
                ms_held_idx,
                mm_wb_freed
            ))
          mnt_phase <= PH_READY;

        if (outcome_mnt) begin
          mnt_ecc <= !svc_applied_t3 && done_ecc_t3;
          if (svc_applied_t3 && convert) begin
            mnt_by_way <= 1'b0;
            mnt_line   <= target_line;
          end
          if (svc_applied_t3 && finish) begin
            mnt_phase         <= PH_DRAIN;
            // a clean that releases its held entry waits for it to retire
            mnt_entry_pending <= svc_alloc_t3 || tp_release_valid_t3;
            mnt_wb_pending    <= svc_wb_t3;
            mnt_wb_idx        <= mm_wb_free_idx;
          end else if (parked) begin
            mnt_phase <= PH_PARKED;
            mnt_wait  <= done_wait_t3;
            mnt_entry <= done_entry_t3;
          end else begin
            mnt_phase <= PH_READY;
          end
        end

        if (mnt_phase == PH_DRAIN) begin
          if (mm_wb_freed && mm_wb_freed_idx == mnt_wb_idx) mnt_wb_pending <= 1'b0;
          if (ms_retire_valid && ms_retire_idx == YL2_MSHR_MAINT) mnt_entry_pending <= 1'b0;
          if (!mnt_wb_pending && !mnt_entry_pending) begin
            mnt_busy    <= 1'b0;
            bk_mnt_done <= 1'b1;
          end
        end
      end

      // flush
      if (cs_flush_start && !flush_active) begin
        flush_active        <= 1'b1;
        flush_phase         <= PH_READY;
        flush_set           <= {SW{1'b0}};
        flush_ways          <= 16'd0;
        flush_ecc           <= 1'b0;
        flush_entry_pending <= 1'b0;
      end else if (flush_active) begin
        if (flush_phase == PH_PARKED && wake_of(
                flush_wait,
                flush_entry,
                flush_set,
                ms_retire_valid,
                ms_retire_idx,
                ms_retire_set,
                ms_held_valid,
                ms_held_idx,
                mm_wb_freed || mnt_wb_release
            ))
          flush_phase <= PH_READY;

        if (ms_retire_valid && ms_retire_idx == YL2_MSHR_MAINT) flush_entry_pending <= 1'b0;

        if (outcome_flush) begin
          flush_ecc  <= !svc_applied_t3 && done_ecc_t3;
          flush_ways <= flush_ways | (svc_applied_t3 ? way_done : 16'd0);
          if (svc_applied_t3 && svc_alloc_t3) flush_entry_pending <= 1'b1;
          if (svc_applied_t3 && set_end) begin
            flush_ways <= 16'd0;
            if (flush_set == LAST_SET) begin
              // every write issued so far is waited for, older victims included
              flush_phase      <= PH_DRAIN;
              flush_wb_pending <= wb_busy_next;
            end else begin
              flush_set   <= flush_set + SET_ONE;
              flush_phase <= PH_READY;
            end
          end else if (parked) begin
            flush_phase <= PH_PARKED;
            flush_wait  <= done_wait_t3;
            flush_entry <= done_entry_t3;
          end else begin
            flush_phase <= PH_READY;
          end
        end

        if (flush_phase == PH_DRAIN) begin
          flush_wb_pending <= flush_wb_pending & ~wb_freed_bit;
          if (flush_wb_pending == {YL2_WB_ENTRIES{1'b0}} && !flush_entry_pending) begin
            flush_active  <= 1'b0;
            bk_flush_done <= 1'b1;
          end
        end
      end

      // scrub, ticks that arrive during a set scrub are carried
      if (due_add) scrub_due <= scrub_due + 4'd1;
      else if (due_take) scrub_due <= scrub_due - 4'd1;

      if (!scrub_active || scrub_ends) begin
        if (scrub_ends) scrub_set <= scrub_set + SET_ONE;
        scrub_active <= scrub_start;
        scrub_phase  <= PH_READY;
        scrub_ways   <= 16'd0;
        scrub_ecc    <= 1'b0;
      end else begin
        if (scrub_phase == PH_PARKED && wake_of(
                scrub_wait,
                scrub_entry,
                scrub_set,
                ms_retire_valid,
                ms_retire_idx,
                ms_retire_set,
                ms_held_valid,
                ms_held_idx,
                mm_wb_freed
            ))
          scrub_phase <= PH_READY;

        if (outcome_scrub) begin
          scrub_ecc  <= !svc_applied_t3 && done_ecc_t3;
          scrub_ways <= scrub_ways | (svc_applied_t3 ? way_done : 16'd0);
          if (parked) begin
            scrub_phase <= PH_PARKED;
            scrub_wait  <= done_wait_t3;
            scrub_entry <= done_entry_t3;
          end else begin
            scrub_phase <= PH_READY;
          end
        end
      end
    end
  end

endmodule
