module yl2_mshr #(
    parameter SETS = 512
) (
    clk,
    rst_n,
    tp_cam_line_t2,
    tp_cam_set_t2,
    ms_cam_hit_t2,
    ms_cam_idx_t2,
    ms_cam_victim_t2,
    ms_cam_mergeable_t2,
    ms_cam_adopt_t2,
    ms_set_ways_t2,
    ms_free_count,
    ms_maint_free,
    tp_alloc_valid_t3,
    tp_alloc_kind_t3,
    tp_alloc_line_t3,
    tp_alloc_set_t3,
    tp_alloc_way_t3,
    tp_alloc_src_t3,
    tp_alloc_opcode_t3,
    tp_alloc_gnt_state_t3,
    tp_alloc_gnt_data_t3,
    tp_alloc_gnt_t3,
    tp_alloc_credit_t3,
    tp_alloc_dir_t3,
    tp_alloc_snp_targets_t3,
    tp_alloc_snp_opcode_t3,
    tp_alloc_victim_t3,
    tp_alloc_victim_line_t3,
    tp_alloc_victim_dir_t3,
    tp_alloc_wb_t3,
    tp_alloc_wb_idx_t3,
    ms_alloc_idx,
    tp_merge_valid_t3,
    tp_merge_idx_t3,
    tp_merge_adopt_t3,
    ms_retire_valid,
    ms_retire_idx,
    ms_retire_set,
    ms_cmp_valid,
    tp_cmp_ready,
    ms_cmp_idx,
    ms_cmp_set,
    ms_cmp_way,
    ms_cmp_tag_we,
    ms_cmp_tag_valid,
    ms_cmp_line,
    ms_cmp_dir,
    tp_cmp_done_valid,
    tp_cmp_done_idx,
    tp_gntd_avail,
    tp_gntn_avail,
    ms_gntd_take,
    ms_gntd_dest,
    ms_gntn_valid,
    tp_gntn_ready,
    ms_gntn_hdr,
    ms_rd_valid,
    mm_rd_ready,
    ms_rd_id,
    ms_rd_line,
    mm_fill_valid,
    mm_fill_id,
    mm_fill_beat,
    mm_fill_data,
    mm_fill_poison,
    ms_wb_release_valid,
    ms_wb_release_idx,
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
    ms_dreq_set,
    ms_dreq_way,
    ms_dreq_gnt_hdr,
    ms_snp_valid,
    sn_snp_ready,
    ms_snp_idx,
    ms_snp_line,
    ms_snp_targets,
    ms_snp_opcode,
    ms_snp_data,
    ms_snp_to_wb,
    ms_snp_wb_idx,
    ms_snp_set,
    ms_snp_way,
    ms_snp_forward,
    ms_snp_gnt_hdr,
    sn_done_valid,
    sn_done_idx,
    sn_done_kept,
    sn_done_data,
    bk_mshr_busy
);

  // the shared constants are included whole, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SW = $clog2(SETS);
  localparam N = YL2_MSHR_ENTRIES;
  localparam [1:0] KIND_ALLOC = 2'd0;
  localparam [1:0] KIND_NOALLOC = 2'd1;
  localparam [1:0] KIND_TRANS = 2'd2;
  localparam [1:0] KIND_MAINT = 2'd3;
  localparam [YL2_MSHR_W-1:0] MISS_ENTRIES = YL2_MSHRS;
  localparam [YL2_MSHR_W-1:0] COUNT_ONE = 1;
  localparam [2:0] MERGE_LIMIT = YL2_MERGE_MAX;

  input clk;
  input rst_n;

  // cam
  input [YL2_LINE_W-1:0] tp_cam_line_t2;
  input [SW-1:0] tp_cam_set_t2;
  output ms_cam_hit_t2;
  output [YL2_MSHR_W-1:0] ms_cam_idx_t2;
  output ms_cam_victim_t2;
  output ms_cam_mergeable_t2;
  output ms_cam_adopt_t2;
  output [YL2_WAYS-1:0] ms_set_ways_t2;
  output [YL2_MSHR_W-1:0] ms_free_count;
  output ms_maint_free;

  // allocation and merge
  input tp_alloc_valid_t3;
  input [1:0] tp_alloc_kind_t3;
  input [YL2_LINE_W-1:0] tp_alloc_line_t3;
  input [SW-1:0] tp_alloc_set_t3;
  input [YL2_WAY_W-1:0] tp_alloc_way_t3;
  input [YL2_SRC_W-1:0] tp_alloc_src_t3;
  input [YL2_OPC_W-1:0] tp_alloc_opcode_t3;
  input [YL2_STATE_W-1:0] tp_alloc_gnt_state_t3;
  input tp_alloc_gnt_data_t3;
  input tp_alloc_gnt_t3;
  input tp_alloc_credit_t3;
  input [YL2_DIR_W-1:0] tp_alloc_dir_t3;
  input [YL2_CORES-1:0] tp_alloc_snp_targets_t3;
  input tp_alloc_snp_opcode_t3;
  input tp_alloc_victim_t3;
  input [YL2_LINE_W-1:0] tp_alloc_victim_line_t3;
  input [YL2_DIR_W-1:0] tp_alloc_victim_dir_t3;
  input tp_alloc_wb_t3;
  input [YL2_WB_W-1:0] tp_alloc_wb_idx_t3;
  output reg [YL2_MSHR_W-1:0] ms_alloc_idx;
  input tp_merge_valid_t3;
  input [YL2_MSHR_W-1:0] tp_merge_idx_t3;
  input tp_merge_adopt_t3;

  // retirement and completion
  output reg ms_retire_valid;
  output reg [YL2_MSHR_W-1:0] ms_retire_idx;
  output [SW-1:0] ms_retire_set;
  output ms_cmp_valid;
  input tp_cmp_ready;
  output [YL2_MSHR_W-1:0] ms_cmp_idx;
  output [SW-1:0] ms_cmp_set;
  output [YL2_WAY_W-1:0] ms_cmp_way;
  output ms_cmp_tag_we;
  output ms_cmp_tag_valid;
  output [YL2_LINE_W-1:0] ms_cmp_line;
  output [YL2_DIR_W-1:0] ms_cmp_dir;
  input tp_cmp_done_valid;
  input [YL2_MSHR_W-1:0] tp_cmp_done_idx;

  // grant credits and dataless grants
  input [YL2_SRCS-1:0] tp_gntd_avail;
  // entries always hold the credit of a dataless grant, so this port is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input [YL2_SRCS-1:0] tp_gntn_avail;
  /* verilator lint_on UNUSEDSIGNAL */
  output ms_gntd_take;
  output [YL2_SRC_W-1:0] ms_gntd_dest;
  output ms_gntn_valid;
  input tp_gntn_ready;
  output [YL2_GNT_HDR_W-1:0] ms_gntn_hdr;

  // memory
  output ms_rd_valid;
  input mm_rd_ready;
  output [YL2_MEM_ID_W-1:0] ms_rd_id;
  output [YL2_LINE_W-1:0] ms_rd_line;
  input mm_fill_valid;
  input [YL2_MEM_ID_W-1:0] mm_fill_id;
  input mm_fill_beat;
  input [YL2_DATA_W-1:0] mm_fill_data;
  input mm_fill_poison;
  output ms_wb_release_valid;
  output [YL2_WB_W-1:0] ms_wb_release_idx;

  // data
  output ms_fill_valid;
  output [SW-1:0] ms_fill_set;
  output [YL2_WAY_W-1:0] ms_fill_way;
  output ms_fill_beat;
  output [YL2_DATA_W-1:0] ms_fill_data;
  output ms_fill_poison;
  output ms_fill_write;
  output ms_fill_forward;
  output [YL2_GNT_HDR_W-1:0] ms_fill_gnt_hdr;
  output ms_dreq_valid;
  input dt_ms_ready;
  output [SW-1:0] ms_dreq_set;
  output [YL2_WAY_W-1:0] ms_dreq_way;
  output [YL2_GNT_HDR_W-1:0] ms_dreq_gnt_hdr;

  // snoop
  output ms_snp_valid;
  input sn_snp_ready;
  output [YL2_MSHR_W-1:0] ms_snp_idx;
  output [YL2_LINE_W-1:0] ms_snp_line;
  output [YL2_CORES-1:0] ms_snp_targets;
  output ms_snp_opcode;
  output ms_snp_data;
  output ms_snp_to_wb;
  output [YL2_WB_W-1:0] ms_snp_wb_idx;
  output [SW-1:0] ms_snp_set;
  output [YL2_WAY_W-1:0] ms_snp_way;
  output ms_snp_forward;
  output [YL2_GNT_HDR_W-1:0] ms_snp_gnt_hdr;
  input sn_done_valid;
  input [YL2_MSHR_W-1:0] sn_done_idx;
  input [YL2_CORES-1:0] sn_done_kept;
  input sn_done_data;

  output [YL2_MSHR_W-1:0] bk_mshr_busy;

  function automatic [YL2_CORES-1:0] core_bit;
    input [YL2_SRC_W-1:0] src;
    begin
      core_bit = {YL2_CORES{1'b0}};
      if (src < YL2_CORES) core_bit[src[YL2_CORE_W-1:0]] = 1'b1;
    end
  endfunction

  // directory word of a filled line
  function automatic [YL2_DIR_W-1:0] fill_dir;
    input [YL2_SRC_W-1:0] src;
    input grant;
    input [YL2_STATE_W-1:0] state;
    reg [YL2_CORES-1:0] sharers;
    reg owner_valid;
    begin
      sharers = {YL2_CORES{1'b0}};
      owner_valid = 1'b0;
      if (grant && (state == YL2_STATE_E || state == YL2_STATE_S)) sharers = core_bit(src);
      if (grant && state == YL2_STATE_E) owner_valid = |sharers;
      fill_dir = {owner_valid, src[YL2_CORE_W-1:0], sharers, 1'b0, YL2_RRPV_INSERT};
    end
  endfunction

  // directory word after a snoop transaction
  function automatic [YL2_DIR_W-1:0] trans_dir;
    input [YL2_DIR_W-1:0] old_dir;
    input [YL2_CORES-1:0] targets;
    input [YL2_CORES-1:0] kept;
    input data;
    input [YL2_SRC_W-1:0] src;
    input grant;
    input [YL2_STATE_W-1:0] state;
    reg [YL2_CORES-1:0] sharers;
    reg [YL2_CORE_W-1:0] owner;
    reg owner_valid;
    begin
      sharers = (old_dir[YL2_DIR_SHARERS_LSB+:YL2_CORES] & ~targets) | (kept & targets);
      owner = old_dir[YL2_DIR_OWNER_LSB+:YL2_CORE_W];
      owner_valid = old_dir[YL2_DIR_OWNER_VALID_BIT] && !targets[owner];
      if (grant && state == YL2_STATE_E) begin
        sharers = core_bit(src);
        owner = src[YL2_CORE_W-1:0];
        owner_valid = |sharers;
      end else if (grant && state == YL2_STATE_S) begin
        sharers = sharers | core_bit(src);
      end
      trans_dir = {owner_valid, owner, sharers, old_dir[YL2_DIR_DIRTY_BIT] | data, 2'b00};
    end
  endfunction

  function automatic [YL2_GNT_HDR_W-1:0] gnt_hdr;
    input [YL2_LINE_W-1:0] line;
    input [YL2_OPC_W-1:0] opcode;
    input [YL2_STATE_W-1:0] state;
    input [YL2_SRC_W-1:0] dest;
    begin
      gnt_hdr = {dest, 1'b0, state, opcode, line};
    end
  endfunction

  // entry fields
  reg [1:0] ent_kind[0:N-1];
  reg [YL2_LINE_W-1:0] ent_line[0:N-1];
  reg [YL2_LINE_W-1:0] ent_vline[0:N-1];
  reg [SW-1:0] ent_set[0:N-1];
  reg [YL2_WAY_W-1:0] ent_way[0:N-1];
  reg [YL2_SRC_W-1:0] ent_src[0:N-1];
  reg [YL2_OPC_W-1:0] ent_opc[0:N-1];
  reg [YL2_STATE_W-1:0] ent_gst[0:N-1];
  reg [YL2_DIR_W-1:0] ent_dir[0:N-1];
  reg [YL2_CORES-1:0] ent_tgt[0:N-1];
  reg [YL2_WB_W-1:0] ent_wbi[0:N-1];
  reg [N-1:0] ent_gdat;
  reg [N-1:0] ent_sop;
  reg [N-1:0] ent_sdat;
  reg [N-1:0] ent_wb;

  // entry progress
  reg [2:0] ent_mcnt[0:N-1];
  reg [N-1:0] act_q;
  reg [N-1:0] snp_need_q;
  reg [N-1:0] snp_wait_q;
  reg [N-1:0] rd_need_q;
  reg [N-1:0] rls_need_q;
  reg [N-1:0] fill0_q;
  reg [N-1:0] fill1_q;
  reg [N-1:0] ffwd_q;
  reg [N-1:0] credit_q;
  reg [N-1:0] gnt_q;
  reg [N-1:0] gnt_busy_q;
  reg [N-1:0] gnt_done_q;
  reg [N-1:0] cmp_need_q;
  reg [N-1:0] cmp_sent_q;
  reg [N-1:0] cmp_done_q;
  reg [N-1:0] vcam_q;

  reg [YL2_MSHR_W-1:0] free_q;
  reg [YL2_MSHR_W-1:0] busy_q;

  // fill beats, one cycle after the memory
  reg f1_valid_q;
  reg [YL2_MEM_ID_W-1:0] f1_id_q;
  reg f1_beat_q;
  reg [YL2_DATA_W-1:0] f1_data_q;
  reg f1_poison_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= mm_fill_valid;
    end
  end

  always @(posedge clk) begin
    if (mm_fill_valid) begin
      f1_id_q <= mm_fill_id;
      f1_beat_q <= mm_fill_beat;
      f1_data_q <= mm_fill_data;
      f1_poison_q <= mm_fill_poison;
    end
  end

  wire [YL2_MSHR_W-1:0] f1_idx = {1'b0, f1_id_q};

  // a clean keeps its line, so its completion writes only the state
  reg [N-1:0] maint_keeps;
  always @(*) begin : keep_flags
    integer e;

    for (e = 0; e < N; e = e + 1) begin
      maint_keeps[e] = ent_kind[e] == KIND_MAINT && ent_gst[e] != YL2_STATE_I;
    end
  end

  // per-entry requests
  reg [N-1:0] fill_done;
  reg [N-1:0] fill_closing;
  reg [N-1:0] snp_idle;
  reg [N-1:0] gnt_ready;
  reg [N-1:0] cmp_ready;
  reg [N-1:0] want_snp;
  reg [N-1:0] want_rd;
  reg [N-1:0] want_rls;
  reg [N-1:0] want_take;
  reg [N-1:0] want_dreq;
  reg [N-1:0] want_gntn;
  reg [N-1:0] want_cmp;
  reg [N-1:0] want_retire;

  always @(*) begin : entry_requests
    integer e;

    for (e = 0; e < N; e = e + 1) begin
      fill_done[e] = fill0_q[e] && fill1_q[e];
      snp_idle[e]  = !snp_need_q[e] && !snp_wait_q[e];
      case (ent_kind[e])
        KIND_ALLOC: begin
          gnt_ready[e] = fill_done[e];
          cmp_ready[e] = fill_done[e] || fill_closing[e];
        end
        KIND_TRANS: begin
          gnt_ready[e] = snp_idle[e];
          cmp_ready[e] = snp_idle[e];
        end
        KIND_MAINT: begin
          gnt_ready[e] = 1'b0;
          cmp_ready[e] = snp_idle[e];
        end
        default: begin
          gnt_ready[e] = 1'b0;
          cmp_ready[e] = 1'b0;
        end
      endcase
      want_snp[e] = act_q[e] && snp_need_q[e];
      want_rd[e] = act_q[e] && rd_need_q[e] && snp_idle[e];
      want_rls[e] = act_q[e] && rls_need_q[e] && snp_idle[e];
      want_take[e] = act_q[e] && gnt_q[e] && ent_gdat[e] && !gnt_done_q[e] && !credit_q[e] &&
          gnt_ready[e] && tp_gntd_avail[ent_src[e]];
      want_dreq[e] = act_q[e] && gnt_q[e] && ent_gdat[e] && !gnt_done_q[e] && !gnt_busy_q[e] &&
          credit_q[e] && gnt_ready[e];
      want_gntn[e] = act_q[e] && gnt_q[e] && !ent_gdat[e] && !gnt_done_q[e] && !gnt_busy_q[e] &&
          credit_q[e] && gnt_ready[e];
      want_cmp[e] = act_q[e] && cmp_need_q[e] && !cmp_sent_q[e] && cmp_ready[e];
      want_retire[e] = act_q[e] && (!gnt_q[e] || gnt_done_q[e]) && (!cmp_need_q[e] || cmp_done_q[e]) &&
          snp_idle[e] && !rls_need_q[e] && !rd_need_q[e] &&
          (fill_done[e] || ent_kind[e] == KIND_TRANS || ent_kind[e] == KIND_MAINT);
    end
  end

  // cam lookup
  reg [N-1:0] cam_line_hit;
  reg [N-1:0] cam_victim_hit;
  reg [N-1:0] merge_ok;
  reg [N-1:0] adopt_ok;
  reg [YL2_WAYS-1:0] set_ways;
  reg [YL2_MSHR_W-1:0] cam_idx;

  always @(*) begin : cam_lookup
    integer e;

    set_ways = {YL2_WAYS{1'b0}};
    cam_idx  = {YL2_MSHR_W{1'b0}};
    for (e = 0; e < N; e = e + 1) begin
      cam_line_hit[e] = act_q[e] && ent_line[e] == tp_cam_line_t2;
      cam_victim_hit[e] = act_q[e] && vcam_q[e] && ent_vline[e] == tp_cam_line_t2;
      merge_ok[e] = ent_kind[e] == KIND_ALLOC && !fill_done[e] && !fill_closing[e] &&
          (ent_mcnt[e] + {2'b00, tp_merge_valid_t3 && tp_merge_idx_t3 == e[YL2_MSHR_W-1:0]}) < MERGE_LIMIT;
      // No fill beat may have passed the fill stage, so the grant and the completion see the
      // adopted requester.
      adopt_ok[e] = merge_ok[e] && ent_opc[e] == YL2_OPC_PREFETCH && !gnt_q[e] && !fill0_q[e] &&
          !fill1_q[e] && !(f1_valid_q && f1_idx == e[YL2_MSHR_W-1:0]);
      if (cam_line_hit[e] || cam_victim_hit[e]) cam_idx = cam_idx | e[YL2_MSHR_W-1:0];
      if (act_q[e] && ent_kind[e] != KIND_NOALLOC && ent_set[e] == tp_cam_set_t2)
        set_ways[ent_way[e]] = 1'b1;
    end
  end

  assign ms_cam_hit_t2 = |(cam_line_hit | cam_victim_hit);
  assign ms_cam_idx_t2 = cam_idx;
  assign ms_cam_victim_t2 = |cam_victim_hit;
  assign ms_cam_mergeable_t2 = |(cam_line_hit & merge_ok) && !(|cam_victim_hit);
  assign ms_cam_adopt_t2 = |(cam_line_hit & adopt_ok) && !(|cam_victim_hit);
  assign ms_set_ways_t2 = set_ways;
  assign ms_free_count = free_q;
  assign ms_maint_free = !act_q[YL2_MSHR_MAINT];
  assign bk_mshr_busy = busy_q;

  // allocation
  reg [YL2_MSHR_W-1:0] lowest_free;
  always @(*) begin : lowest_free_entry
    integer e;

    lowest_free = {YL2_MSHR_W{1'b0}};
    for (e = YL2_MSHRS - 1; e >= 0; e = e - 1) begin
      if (!act_q[e]) lowest_free = e[YL2_MSHR_W-1:0];
    end
    ms_alloc_idx = (tp_alloc_kind_t3 == KIND_MAINT) ? YL2_MSHR_MAINT : lowest_free;
  end

  // only an entry that waits for the back-invalidation is released, the others write at once
  wire alloc_wb_wait = tp_alloc_wb_t3 &&
      (tp_alloc_kind_t3 == KIND_MAINT || tp_alloc_victim_dir_t3[YL2_DIR_OWNER_VALID_BIT]);
  wire alloc_victim_held = tp_alloc_victim_t3 &&
      (|tp_alloc_victim_dir_t3[YL2_DIR_SHARERS_LSB+:YL2_CORES]);
  wire [YL2_CORE_W-1:0] alloc_owner = tp_alloc_dir_t3[YL2_DIR_OWNER_LSB+:YL2_CORE_W];
  reg alloc_snp;
  reg alloc_sdat;
  reg [YL2_CORES-1:0] alloc_tgt;
  reg alloc_sop;
  reg [YL2_DIR_W-1:0] alloc_dir;

  always @(*) begin
    alloc_tgt  = tp_alloc_snp_targets_t3;
    alloc_sop  = tp_alloc_snp_opcode_t3;
    alloc_snp  = |tp_alloc_snp_targets_t3;
    alloc_sdat = 1'b0;
    alloc_dir  = tp_alloc_dir_t3;
    case (tp_alloc_kind_t3)
      KIND_ALLOC: begin
        alloc_tgt  = tp_alloc_victim_dir_t3[YL2_DIR_SHARERS_LSB+:YL2_CORES];
        alloc_sop  = YL2_SNP_INVALIDATE;
        alloc_snp  = alloc_victim_held;
        alloc_sdat = tp_alloc_victim_dir_t3[YL2_DIR_OWNER_VALID_BIT];
        alloc_dir  = fill_dir(tp_alloc_src_t3, tp_alloc_gnt_t3, tp_alloc_gnt_state_t3);
      end
      KIND_NOALLOC: begin
        alloc_snp = 1'b0;
      end
      KIND_TRANS: begin
        alloc_sdat = tp_alloc_dir_t3[YL2_DIR_OWNER_VALID_BIT] && tp_alloc_snp_targets_t3[alloc_owner];
        if (!alloc_snp)
          alloc_dir = trans_dir(
            tp_alloc_dir_t3,
            tp_alloc_snp_targets_t3,
            {YL2_CORES{1'b0}},
            1'b0,
            tp_alloc_src_t3,
            tp_alloc_gnt_t3,
            tp_alloc_gnt_state_t3
          );
      end
      default: begin
        // maintenance that keeps the line (clean) writes the cleaned word, the others drop it
        alloc_sdat = 1'b1;
        alloc_dir  = (tp_alloc_gnt_state_t3 != YL2_STATE_I) ? tp_alloc_dir_t3 : {YL2_DIR_W{1'b0}};
      end
    endcase
  end

  // a lookup merges in T3 what it saw in T2, so the last beat in flight already closes the entry
  always @(*) begin : closing_beat
    integer e;

    for (e = 0; e < N; e = e + 1) begin
      fill_closing[e] = f1_valid_q && f1_beat_q && f1_idx == e[YL2_MSHR_W-1:0];
    end
  end

  wire [YL2_SRC_W-1:0] f1_src = ent_src[f1_idx];
  wire f1_first = !fill0_q[f1_idx] && !fill1_q[f1_idx];
  wire f1_wants_gnt = gnt_q[f1_idx] && ent_gdat[f1_idx] && !gnt_done_q[f1_idx];
  wire f1_fwd_now = f1_wants_gnt && (credit_q[f1_idx] || tp_gntd_avail[f1_src]);
  wire f1_take = f1_valid_q && f1_first && f1_wants_gnt && !credit_q[f1_idx] && tp_gntd_avail[f1_src];
  wire f1_forward = f1_first ? f1_fwd_now : ffwd_q[f1_idx];

  assign ms_fill_valid = f1_valid_q;
  assign ms_fill_set = ent_set[f1_idx];
  assign ms_fill_way = ent_way[f1_idx];
  assign ms_fill_beat = f1_beat_q;
  assign ms_fill_data = f1_data_q;
  assign ms_fill_poison = f1_poison_q;
  assign ms_fill_write = ent_kind[f1_idx] == KIND_ALLOC;
  assign ms_fill_forward = f1_forward;
  assign ms_fill_gnt_hdr = gnt_hdr(ent_line[f1_idx], ent_opc[f1_idx], ent_gst[f1_idx], f1_src);

  // arbiters
  wire [N-1:0] snp_grant;
  wire snp_any;
  wire [YL2_MSHR_W-1:0] snp_gidx;
  wire [N-1:0] rd_grant;
  wire rd_any;
  wire [YL2_MSHR_W-1:0] rd_gidx;
  wire [N-1:0] take_grant;
  wire take_any;
  wire [YL2_MSHR_W-1:0] take_gidx;
  wire [N-1:0] dreq_grant;
  wire dreq_any;
  wire [YL2_MSHR_W-1:0] dreq_gidx;
  wire [N-1:0] gntn_grant;
  wire gntn_any;
  wire [YL2_MSHR_W-1:0] gntn_gidx;
  wire [N-1:0] cmp_grant;
  wire cmp_any;
  wire [YL2_MSHR_W-1:0] cmp_gidx;

  reg snp_valid_q;
  reg rd_valid_q;
  reg dreq_valid_q;
  reg gntn_valid_q;
  reg cmp_valid_q;

  // a miss without a back-invalidation sends its read in the cycle after allocation
  wire alloc_reads = tp_alloc_valid_t3 && !alloc_snp &&
      (tp_alloc_kind_t3 == KIND_ALLOC || tp_alloc_kind_t3 == KIND_NOALLOC);
  wire rd_free = !rd_valid_q || mm_rd_ready;
  wire rd_direct = alloc_reads && rd_free && !rd_any;

  wire snp_load = snp_any && (!snp_valid_q || sn_snp_ready);
  wire rd_load = rd_any && rd_free;
  wire take_fire = take_any && !f1_take;
  wire dreq_load = dreq_any && (!dreq_valid_q || dt_ms_ready);
  wire gntn_load = gntn_any && (!gntn_valid_q || tp_gntn_ready);
  wire cmp_load = cmp_any && (!cmp_valid_q || tp_cmp_ready);

  yl2_rr_arb #(
      .N(N)
  ) u_snp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(want_snp),
      .advance(snp_load),
      .grant(snp_grant),
      .grant_valid(snp_any),
      .grant_idx(snp_gidx)
  );

  yl2_rr_arb #(
      .N(N)
  ) u_rd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(want_rd),
      .advance(rd_load),
      .grant(rd_grant),
      .grant_valid(rd_any),
      .grant_idx(rd_gidx)
  );

  yl2_rr_arb #(
      .N(N)
  ) u_take_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(want_take),
      .advance(take_fire),
      .grant(take_grant),
      .grant_valid(take_any),
      .grant_idx(take_gidx)
  );

  yl2_rr_arb #(
      .N(N)
  ) u_dreq_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(want_dreq),
      .advance(dreq_load),
      .grant(dreq_grant),
      .grant_valid(dreq_any),
      .grant_idx(dreq_gidx)
  );

  yl2_rr_arb #(
      .N(N)
  ) u_gntn_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(want_gntn),
      .advance(gntn_load),
      .grant(gntn_grant),
      .grant_valid(gntn_any),
      .grant_idx(gntn_gidx)
  );

  yl2_rr_arb #(
      .N(N)
  ) u_cmp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(want_cmp),
      .advance(cmp_load),
      .grant(cmp_grant),
      .grant_valid(cmp_any),
      .grant_idx(cmp_gidx)
  );

  assign ms_gntd_take = f1_take || take_fire;
  assign ms_gntd_dest = f1_take ? f1_src : ent_src[take_gidx];

  // releases and retirement need no handshake, so the lowest index goes first
  reg rls_any;
  reg [YL2_MSHR_W-1:0] rls_gidx;
  reg [N-1:0] rls_grant;
  reg [N-1:0] retire_grant;

  always @(*) begin : release_and_retire
    integer e;

    rls_any = 1'b0;
    rls_gidx = {YL2_MSHR_W{1'b0}};
    ms_retire_valid = 1'b0;
    ms_retire_idx = {YL2_MSHR_W{1'b0}};
    for (e = N - 1; e >= 0; e = e - 1) begin
      if (want_rls[e]) begin
        rls_any  = 1'b1;
        rls_gidx = e[YL2_MSHR_W-1:0];
      end
      if (want_retire[e]) begin
        ms_retire_valid = 1'b1;
        ms_retire_idx   = e[YL2_MSHR_W-1:0];
      end
    end
    for (e = 0; e < N; e = e + 1) begin
      rls_grant[e] = rls_any && rls_gidx == e[YL2_MSHR_W-1:0];
      retire_grant[e] = ms_retire_valid && ms_retire_idx == e[YL2_MSHR_W-1:0];
    end
  end

  assign ms_retire_set = ent_set[ms_retire_idx];

  // output registers
  reg [YL2_MSHR_W-1:0] snp_idx_q;
  reg [YL2_LINE_W-1:0] snp_line_q;
  reg [YL2_CORES-1:0] snp_targets_q;
  reg snp_opcode_q;
  reg snp_data_q;
  reg snp_to_wb_q;
  reg [YL2_WB_W-1:0] snp_wb_idx_q;
  reg [SW-1:0] snp_set_q;
  reg [YL2_WAY_W-1:0] snp_way_q;
  reg snp_forward_q;
  reg [YL2_GNT_HDR_W-1:0] snp_gnt_hdr_q;
  reg [YL2_MEM_ID_W-1:0] rd_id_q;
  reg [YL2_LINE_W-1:0] rd_line_q;
  reg rls_valid_q;
  reg [YL2_WB_W-1:0] rls_idx_q;
  reg [YL2_MSHR_W-1:0] dreq_idx_q;
  reg [SW-1:0] dreq_set_q;
  reg [YL2_WAY_W-1:0] dreq_way_q;
  reg [YL2_GNT_HDR_W-1:0] dreq_hdr_q;
  reg [YL2_MSHR_W-1:0] gntn_idx_q;
  reg [YL2_GNT_HDR_W-1:0] gntn_hdr_q;
  reg [YL2_MSHR_W-1:0] cmp_idx_q;
  reg [SW-1:0] cmp_set_q;
  reg [YL2_WAY_W-1:0] cmp_way_q;
  reg cmp_tag_we_q;
  reg cmp_tag_valid_q;
  reg [YL2_LINE_W-1:0] cmp_line_q;
  reg [YL2_DIR_W-1:0] cmp_dir_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_valid_q  <= 1'b0;
      rd_valid_q   <= 1'b0;
      rls_valid_q  <= 1'b0;
      dreq_valid_q <= 1'b0;
      gntn_valid_q <= 1'b0;
      cmp_valid_q  <= 1'b0;
    end else begin
      if (snp_load) snp_valid_q <= 1'b1;
      else if (sn_snp_ready) snp_valid_q <= 1'b0;
      if (rd_load || rd_direct) rd_valid_q <= 1'b1;
      else if (mm_rd_ready) rd_valid_q <= 1'b0;
      rls_valid_q <= rls_any;
      if (dreq_load) dreq_valid_q <= 1'b1;
      else if (dt_ms_ready) dreq_valid_q <= 1'b0;
      if (gntn_load) gntn_valid_q <= 1'b1;
      else if (tp_gntn_ready) gntn_valid_q <= 1'b0;
      if (cmp_load) cmp_valid_q <= 1'b1;
      else if (tp_cmp_ready) cmp_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (snp_load) begin
      snp_idx_q <= snp_gidx;
      snp_line_q <= (ent_kind[snp_gidx] == KIND_ALLOC) ? ent_vline[snp_gidx] : ent_line[snp_gidx];
      snp_targets_q <= ent_tgt[snp_gidx];
      snp_opcode_q <= ent_sop[snp_gidx];
      snp_data_q <= ent_sdat[snp_gidx];
      snp_to_wb_q <= ent_kind[snp_gidx] == KIND_ALLOC || ent_wb[snp_gidx];
      snp_wb_idx_q <= ent_wbi[snp_gidx];
      snp_set_q <= ent_set[snp_gidx];
      snp_way_q <= ent_way[snp_gidx];
      snp_forward_q <= ent_kind[snp_gidx] == KIND_TRANS && gnt_q[snp_gidx] && ent_gdat[snp_gidx] &&
          credit_q[snp_gidx];
      snp_gnt_hdr_q <= gnt_hdr(
          ent_line[snp_gidx], ent_opc[snp_gidx], ent_gst[snp_gidx], ent_src[snp_gidx]
      );
    end
    if (rd_direct) begin
      rd_id_q   <= ms_alloc_idx[YL2_MEM_ID_W-1:0];
      rd_line_q <= tp_alloc_line_t3;
    end else if (rd_load) begin
      rd_id_q   <= rd_gidx[YL2_MEM_ID_W-1:0];
      rd_line_q <= ent_line[rd_gidx];
    end
    if (rls_any) rls_idx_q <= ent_wbi[rls_gidx];
    if (dreq_load) begin
      dreq_idx_q <= dreq_gidx;
      dreq_set_q <= ent_set[dreq_gidx];
      dreq_way_q <= ent_way[dreq_gidx];
      dreq_hdr_q <= gnt_hdr(
          ent_line[dreq_gidx], ent_opc[dreq_gidx], ent_gst[dreq_gidx], ent_src[dreq_gidx]
      );
    end
    if (gntn_load) begin
      gntn_idx_q <= gntn_gidx;
      gntn_hdr_q <= gnt_hdr(
          ent_line[gntn_gidx], ent_opc[gntn_gidx], ent_gst[gntn_gidx], ent_src[gntn_gidx]
      );
    end
    if (cmp_load) begin
      cmp_idx_q <= cmp_gidx;
      cmp_set_q <= ent_set[cmp_gidx];
      cmp_way_q <= ent_way[cmp_gidx];
      cmp_tag_we_q <= ent_kind[cmp_gidx] != KIND_TRANS && !maint_keeps[cmp_gidx];
      cmp_tag_valid_q <= ent_kind[cmp_gidx] == KIND_ALLOC;
      cmp_line_q <= ent_line[cmp_gidx];
      cmp_dir_q <= ent_dir[cmp_gidx];
    end
  end

  assign ms_snp_valid = snp_valid_q;
  assign ms_snp_idx = snp_idx_q;
  assign ms_snp_line = snp_line_q;
  assign ms_snp_targets = snp_targets_q;
  assign ms_snp_opcode = snp_opcode_q;
  assign ms_snp_data = snp_data_q;
  assign ms_snp_to_wb = snp_to_wb_q;
  assign ms_snp_wb_idx = snp_wb_idx_q;
  assign ms_snp_set = snp_set_q;
  assign ms_snp_way = snp_way_q;
  assign ms_snp_forward = snp_forward_q;
  assign ms_snp_gnt_hdr = snp_gnt_hdr_q;
  assign ms_rd_valid = rd_valid_q;
  assign ms_rd_id = rd_id_q;
  assign ms_rd_line = rd_line_q;
  assign ms_wb_release_valid = rls_valid_q;
  assign ms_wb_release_idx = rls_idx_q;
  assign ms_dreq_valid = dreq_valid_q;
  assign ms_dreq_set = dreq_set_q;
  assign ms_dreq_way = dreq_way_q;
  assign ms_dreq_gnt_hdr = dreq_hdr_q;
  assign ms_gntn_valid = gntn_valid_q;
  assign ms_gntn_hdr = gntn_hdr_q;
  assign ms_cmp_valid = cmp_valid_q;
  assign ms_cmp_idx = cmp_idx_q;
  assign ms_cmp_set = cmp_set_q;
  assign ms_cmp_way = cmp_way_q;
  assign ms_cmp_tag_we = cmp_tag_we_q;
  assign ms_cmp_tag_valid = cmp_tag_valid_q;
  assign ms_cmp_line = cmp_line_q;
  assign ms_cmp_dir = cmp_dir_q;

  // entry events
  wire adopt_merge = tp_merge_valid_t3 && tp_merge_adopt_t3;
  wire alloc_miss = tp_alloc_valid_t3 && tp_alloc_kind_t3 != KIND_MAINT;
  wire retire_miss = ms_retire_valid && ms_retire_idx != YL2_MSHR_MAINT;
  wire dreq_accept = dreq_valid_q && dt_ms_ready;
  wire gntn_accept = gntn_valid_q && tp_gntn_ready;
  wire [YL2_DIR_W-1:0] done_dir = trans_dir(
      ent_dir[sn_done_idx],
      ent_tgt[sn_done_idx],
      sn_done_kept,
      sn_done_data,
      ent_src[sn_done_idx],
      gnt_q[sn_done_idx],
      ent_gst[sn_done_idx]
  );
  wire [YL2_DIR_W-1:0] kept_dir = trans_dir(
      ent_dir[sn_done_idx],
      ent_tgt[sn_done_idx],
      sn_done_kept,
      sn_done_data,
      ent_src[sn_done_idx],
      1'b0,
      ent_gst[sn_done_idx]
  );
  wire done_forwarded = ent_kind[sn_done_idx] == KIND_TRANS && gnt_q[sn_done_idx] &&
      ent_gdat[sn_done_idx] && credit_q[sn_done_idx] && sn_done_data;

  always @(posedge clk or negedge rst_n) begin : entry_progress
    integer e;

    if (!rst_n) begin
      act_q <= {N{1'b0}};
      snp_need_q <= {N{1'b0}};
      snp_wait_q <= {N{1'b0}};
      rd_need_q <= {N{1'b0}};
      rls_need_q <= {N{1'b0}};
      fill0_q <= {N{1'b0}};
      fill1_q <= {N{1'b0}};
      ffwd_q <= {N{1'b0}};
      credit_q <= {N{1'b0}};
      gnt_q <= {N{1'b0}};
      gnt_busy_q <= {N{1'b0}};
      gnt_done_q <= {N{1'b0}};
      cmp_need_q <= {N{1'b0}};
      cmp_sent_q <= {N{1'b0}};
      cmp_done_q <= {N{1'b0}};
      vcam_q <= {N{1'b0}};
      for (e = 0; e < N; e = e + 1) ent_mcnt[e] <= 3'd0;
      free_q <= MISS_ENTRIES;
      busy_q <= {YL2_MSHR_W{1'b0}};
    end else begin
      if (alloc_miss && !retire_miss) begin
        free_q <= free_q - COUNT_ONE;
        busy_q <= busy_q + COUNT_ONE;
      end else if (retire_miss && !alloc_miss) begin
        free_q <= free_q + COUNT_ONE;
        busy_q <= busy_q - COUNT_ONE;
      end

      for (e = 0; e < N; e = e + 1) begin
        if (tp_alloc_valid_t3 && ms_alloc_idx == e[YL2_MSHR_W-1:0]) begin
          act_q[e] <= 1'b1;
          snp_need_q[e] <= alloc_snp;
          snp_wait_q[e] <= 1'b0;
          rd_need_q[e] <= (tp_alloc_kind_t3 == KIND_ALLOC || tp_alloc_kind_t3 == KIND_NOALLOC) &&
              !rd_direct;
          rls_need_q[e] <= alloc_wb_wait;
          fill0_q[e] <= 1'b0;
          fill1_q[e] <= 1'b0;
          ffwd_q[e] <= 1'b0;
          credit_q[e] <= tp_alloc_credit_t3;
          gnt_q[e] <= tp_alloc_gnt_t3;
          gnt_busy_q[e] <= 1'b0;
          gnt_done_q[e] <= 1'b0;
          cmp_need_q[e] <= tp_alloc_kind_t3 != KIND_NOALLOC;
          cmp_sent_q[e] <= 1'b0;
          cmp_done_q[e] <= 1'b0;
          vcam_q[e] <= tp_alloc_kind_t3 == KIND_ALLOC && tp_alloc_victim_t3;
          ent_mcnt[e] <= 3'd0;
        end else begin
          if (retire_grant[e]) act_q[e] <= 1'b0;
          if (tp_merge_valid_t3 && tp_merge_idx_t3 == e[YL2_MSHR_W-1:0]) begin
            ent_mcnt[e] <= ent_mcnt[e] + 3'd1;
            if (tp_merge_adopt_t3) gnt_q[e] <= 1'b1;
          end

          // snoop
          if (snp_load && snp_grant[e]) begin
            snp_need_q[e] <= 1'b0;
            snp_wait_q[e] <= 1'b1;
          end
          if (sn_done_valid && sn_done_idx == e[YL2_MSHR_W-1:0]) snp_wait_q[e] <= 1'b0;

          // memory
          if (rd_load && rd_grant[e]) rd_need_q[e] <= 1'b0;
          if (rls_grant[e]) rls_need_q[e] <= 1'b0;
          if (f1_valid_q && f1_idx == e[YL2_MSHR_W-1:0]) begin
            if (f1_beat_q) fill1_q[e] <= 1'b1;
            else fill0_q[e] <= 1'b1;
            if (f1_first) ffwd_q[e] <= f1_fwd_now;
          end

          // grant
          if (take_fire && take_grant[e]) credit_q[e] <= 1'b1;
          if ((dreq_load && dreq_grant[e]) || (gntn_load && gntn_grant[e])) gnt_busy_q[e] <= 1'b1;
          if ((dreq_accept && dreq_idx_q == e[YL2_MSHR_W-1:0]) || (gntn_accept && gntn_idx_q == e[YL2_MSHR_W-1:0]) ||
              (f1_valid_q && f1_idx == e[YL2_MSHR_W-1:0] && f1_first && f1_fwd_now) ||
              (sn_done_valid && sn_done_idx == e[YL2_MSHR_W-1:0] && done_forwarded)) begin
            gnt_busy_q[e] <= 1'b0;
            gnt_done_q[e] <= 1'b1;
            credit_q[e]   <= 1'b0;
          end

          // completion
          if (cmp_load && cmp_grant[e]) cmp_sent_q[e] <= 1'b1;
          if (tp_cmp_done_valid && tp_cmp_done_idx == e[YL2_MSHR_W-1:0]) begin
            cmp_done_q[e] <= 1'b1;
            vcam_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin : entry_fields
    integer e;

    for (e = 0; e < N; e = e + 1) begin
      if (tp_alloc_valid_t3 && ms_alloc_idx == e[YL2_MSHR_W-1:0]) begin
        ent_kind[e] <= tp_alloc_kind_t3;
        ent_line[e] <= tp_alloc_line_t3;
        ent_vline[e] <= tp_alloc_victim_line_t3;
        ent_set[e] <= tp_alloc_set_t3;
        ent_way[e] <= tp_alloc_way_t3;
        ent_src[e] <= tp_alloc_src_t3;
        ent_opc[e] <= tp_alloc_opcode_t3;
        ent_gst[e] <= tp_alloc_gnt_state_t3;
        ent_dir[e] <= alloc_dir;
        ent_tgt[e] <= alloc_tgt;
        ent_wbi[e] <= tp_alloc_wb_idx_t3;
        ent_gdat[e] <= tp_alloc_gnt_data_t3;
        ent_sop[e] <= alloc_sop;
        ent_sdat[e] <= alloc_sdat;
        ent_wb[e] <= tp_alloc_wb_t3;
      end else if (adopt_merge && tp_merge_idx_t3 == e[YL2_MSHR_W-1:0]) begin
        ent_src[e]  <= tp_alloc_src_t3;
        ent_opc[e]  <= tp_alloc_opcode_t3;
        ent_gst[e]  <= YL2_STATE_E;
        ent_gdat[e] <= 1'b1;
        ent_dir[e]  <= fill_dir(tp_alloc_src_t3, 1'b1, YL2_STATE_E);
      end else if (sn_done_valid && sn_done_idx == e[YL2_MSHR_W-1:0] && ent_kind[e] == KIND_TRANS) begin
        ent_dir[e] <= done_dir;
      end else if (sn_done_valid && sn_done_idx == e[YL2_MSHR_W-1:0] && maint_keeps[e]) begin
        ent_dir[e] <= kept_dir;
      end
    end
  end

endmodule
