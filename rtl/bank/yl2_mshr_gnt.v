module yl2_mshr_gnt (
    clk,
    tp_alloc_valid_t3,
    ms_alloc_idx,
    tp_alloc_kind_t3,
    tp_alloc_src_t3,
    tp_alloc_opcode_t3,
    tp_alloc_gnt_state_t3,
    tp_alloc_gnt_t3,
    tp_alloc_dir_t3,
    tp_alloc_snp_targets_t3,
    tp_alloc_snp_opcode_t3,
    tp_alloc_victim_dir_t3,
    tp_alloc_wb_t3,
    tp_alloc_wb_idx_t3,
    tp_merge_valid_t3,
    tp_merge_idx_t3,
    tp_merge_adopt_t3,
    kind_trans,
    kind_maint,
    tp_gntd_avail,
    src_avail,
    credit_wait,
    ms_gntd_wait,
    prefetch,
    f1_take,
    f1_idx,
    take_gidx,
    snp_load,
    snp_gidx,
    snp_alloc,
    rls_any,
    rls_gidx,
    dreq_load,
    dreq_gidx,
    gntn_load,
    gntn_gidx,
    cmp_load,
    cmp_gidx,
    ms_gntd_dest,
    fill_hdr_grant,
    dreq_hdr_grant,
    gntn_hdr_grant,
    snp_hdr_grant,
    ms_snp_targets,
    ms_snp_opcode,
    ms_snp_data,
    ms_snp_to_wb,
    ms_snp_wb_idx,
    ms_wb_release_idx,
    ms_cmp_tag_we,
    ms_cmp_dir,
    sn_done_valid,
    sn_done_idx,
    sn_done_kept,
    sn_done_data,
    done_gnt
);

  // the shared constants are included whole, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = YL2_MSHR_ENTRIES;
  localparam HDR_W = YL2_GNT_HDR_W - YL2_LINE_W;
  localparam [1:0] KIND_ALLOC = 2'd0;
  localparam [1:0] KIND_NOALLOC = 2'd1;
  localparam [1:0] KIND_TRANS = 2'd2;

  input clk;

  // allocation and merge
  input tp_alloc_valid_t3;
  input [YL2_MSHR_W-1:0] ms_alloc_idx;
  input [1:0] tp_alloc_kind_t3;
  input [YL2_SRC_W-1:0] tp_alloc_src_t3;
  input [YL2_OPC_W-1:0] tp_alloc_opcode_t3;
  input [YL2_STATE_W-1:0] tp_alloc_gnt_state_t3;
  input tp_alloc_gnt_t3;
  input [YL2_DIR_W-1:0] tp_alloc_dir_t3;
  input [YL2_CORES-1:0] tp_alloc_snp_targets_t3;
  input tp_alloc_snp_opcode_t3;
  input [YL2_DIR_W-1:0] tp_alloc_victim_dir_t3;
  input tp_alloc_wb_t3;
  input [YL2_WB_W-1:0] tp_alloc_wb_idx_t3;
  input tp_merge_valid_t3;
  input [YL2_MSHR_W-1:0] tp_merge_idx_t3;
  input tp_merge_adopt_t3;

  // entry state
  input [N-1:0] kind_trans;
  input [N-1:0] kind_maint;
  input [YL2_SRCS-1:0] tp_gntd_avail;
  output reg [N-1:0] src_avail;
  input [N-1:0] credit_wait;
  output reg [YL2_SRCS-1:0] ms_gntd_wait;
  output reg [N-1:0] prefetch;

  // entry chosen for each field read
  input f1_take;
  input [YL2_MSHR_W-1:0] f1_idx;
  input [YL2_MSHR_W-1:0] take_gidx;
  input snp_load;
  input [YL2_MSHR_W-1:0] snp_gidx;
  input snp_alloc;
  input rls_any;
  input [YL2_MSHR_W-1:0] rls_gidx;
  input dreq_load;
  input [YL2_MSHR_W-1:0] dreq_gidx;
  input gntn_load;
  input [YL2_MSHR_W-1:0] gntn_gidx;
  input cmp_load;
  input [YL2_MSHR_W-1:0] cmp_gidx;

  // grant fields of the chosen entries, the header above its line
  output [YL2_SRC_W-1:0] ms_gntd_dest;
  output [HDR_W-1:0] fill_hdr_grant;
  output [HDR_W-1:0] dreq_hdr_grant;
  output [HDR_W-1:0] gntn_hdr_grant;
  output [HDR_W-1:0] snp_hdr_grant;
  output [YL2_CORES-1:0] ms_snp_targets;
  output ms_snp_opcode;
  output ms_snp_data;
  output ms_snp_to_wb;
  output [YL2_WB_W-1:0] ms_snp_wb_idx;
  output [YL2_WB_W-1:0] ms_wb_release_idx;
  output ms_cmp_tag_we;
  output [YL2_DIR_W-1:0] ms_cmp_dir;

  // snoop results
  input sn_done_valid;
  input [YL2_MSHR_W-1:0] sn_done_idx;
  input [YL2_CORES-1:0] sn_done_kept;
  input sn_done_data;
  input done_gnt;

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

  // grant header above the line: destination, a zero bit, state and opcode
  function automatic [HDR_W-1:0] hdr_grant;
    input [YL2_OPC_W-1:0] opcode;
    input [YL2_STATE_W-1:0] state;
    input [YL2_SRC_W-1:0] dest;
    begin
      hdr_grant = {dest, 1'b0, state, opcode};
    end
  endfunction

  // entry fields
  reg [YL2_SRC_W-1:0] ent_src[0:N-1];
  reg [YL2_OPC_W-1:0] ent_opc[0:N-1];
  reg [YL2_STATE_W-1:0] ent_gst[0:N-1];
  reg [YL2_DIR_W-1:0] ent_dir[0:N-1];
  reg [YL2_CORES-1:0] ent_tgt[0:N-1];
  reg [YL2_WB_W-1:0] ent_wbi[0:N-1];
  reg [N-1:0] ent_sop;
  reg [N-1:0] ent_sdat;
  reg [N-1:0] ent_wb;

  // a clean keeps its line, so its completion writes only the state
  reg [N-1:0] maint_keeps;
  always @(*) begin : entry_flags
    integer e;

    for (e = 0; e < N; e = e + 1) begin
      maint_keeps[e] = kind_maint[e] && ent_gst[e] != YL2_STATE_I;
      src_avail[e] = tp_gntd_avail[ent_src[e]];
      prefetch[e] = ent_opc[e] == YL2_OPC_PREFETCH;
    end
  end

  // destinations an entry waits on, kept from T0 so a returned credit cannot go to a new hit
  always @(*) begin : waited_destinations
    integer e;
    integer dest;

    ms_gntd_wait = {YL2_SRCS{1'b0}};
    for (e = 0; e < N; e = e + 1) begin
      for (dest = 0; dest < YL2_SRCS; dest = dest + 1) begin
        if (credit_wait[e] && ent_src[e] == dest[YL2_SRC_W-1:0]) ms_gntd_wait[dest] = 1'b1;
      end
    end
  end

  // allocation
  wire [YL2_CORE_W-1:0] alloc_owner = tp_alloc_dir_t3[YL2_DIR_OWNER_LSB+:YL2_CORE_W];
  reg alloc_sdat;
  reg [YL2_CORES-1:0] alloc_tgt;
  reg alloc_sop;
  reg [YL2_DIR_W-1:0] alloc_dir;

  always @(*) begin
    alloc_tgt  = tp_alloc_snp_targets_t3;
    alloc_sop  = tp_alloc_snp_opcode_t3;
    alloc_sdat = 1'b0;
    alloc_dir  = tp_alloc_dir_t3;
    case (tp_alloc_kind_t3)
      KIND_ALLOC: begin
        alloc_tgt  = tp_alloc_victim_dir_t3[YL2_DIR_SHARERS_LSB+:YL2_CORES];
        alloc_sop  = YL2_SNP_INVALIDATE;
        alloc_sdat = tp_alloc_victim_dir_t3[YL2_DIR_OWNER_VALID_BIT];
        alloc_dir  = fill_dir(tp_alloc_src_t3, tp_alloc_gnt_t3, tp_alloc_gnt_state_t3);
      end
      // a read without allocation keeps the defaults
      KIND_NOALLOC: begin
      end
      KIND_TRANS: begin
        alloc_sdat = tp_alloc_dir_t3[YL2_DIR_OWNER_VALID_BIT] && tp_alloc_snp_targets_t3[alloc_owner];
        if (!(|tp_alloc_snp_targets_t3))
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

  // fill beat and credit take
  assign fill_hdr_grant = hdr_grant(ent_opc[f1_idx], ent_gst[f1_idx], ent_src[f1_idx]);
  assign ms_gntd_dest   = f1_take ? ent_src[f1_idx] : ent_src[take_gidx];

  // output registers
  reg [YL2_CORES-1:0] snp_targets_q;
  reg snp_opcode_q;
  reg snp_data_q;
  reg snp_to_wb_q;
  reg [YL2_WB_W-1:0] snp_wb_idx_q;
  reg [HDR_W-1:0] snp_hdr_q;
  reg [YL2_WB_W-1:0] rls_idx_q;
  reg [HDR_W-1:0] dreq_hdr_q;
  reg [HDR_W-1:0] gntn_hdr_q;
  reg cmp_tag_we_q;
  reg [YL2_DIR_W-1:0] cmp_dir_q;

  always @(posedge clk) begin
    if (snp_load) begin
      snp_targets_q <= ent_tgt[snp_gidx];
      snp_opcode_q <= ent_sop[snp_gidx];
      snp_data_q <= ent_sdat[snp_gidx];
      snp_to_wb_q <= snp_alloc || ent_wb[snp_gidx];
      snp_wb_idx_q <= ent_wbi[snp_gidx];
      snp_hdr_q <= hdr_grant(ent_opc[snp_gidx], ent_gst[snp_gidx], ent_src[snp_gidx]);
    end
    if (rls_any) rls_idx_q <= ent_wbi[rls_gidx];
    if (dreq_load)
      dreq_hdr_q <= hdr_grant(ent_opc[dreq_gidx], ent_gst[dreq_gidx], ent_src[dreq_gidx]);
    if (gntn_load)
      gntn_hdr_q <= hdr_grant(ent_opc[gntn_gidx], ent_gst[gntn_gidx], ent_src[gntn_gidx]);
    if (cmp_load) begin
      cmp_tag_we_q <= !kind_trans[cmp_gidx] && !maint_keeps[cmp_gidx];
      cmp_dir_q <= ent_dir[cmp_gidx];
    end
  end

  assign ms_snp_targets = snp_targets_q;
  assign ms_snp_opcode = snp_opcode_q;
  assign ms_snp_data = snp_data_q;
  assign ms_snp_to_wb = snp_to_wb_q;
  assign ms_snp_wb_idx = snp_wb_idx_q;
  assign snp_hdr_grant = snp_hdr_q;
  assign ms_wb_release_idx = rls_idx_q;
  assign dreq_hdr_grant = dreq_hdr_q;
  assign gntn_hdr_grant = gntn_hdr_q;
  assign ms_cmp_tag_we = cmp_tag_we_q;
  assign ms_cmp_dir = cmp_dir_q;

  // directory word after the snoop responses
  wire adopt_merge = tp_merge_valid_t3 && tp_merge_adopt_t3;
  wire [YL2_DIR_W-1:0] done_dir = trans_dir(
      ent_dir[sn_done_idx],
      ent_tgt[sn_done_idx],
      sn_done_kept,
      sn_done_data,
      ent_src[sn_done_idx],
      done_gnt,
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

  always @(posedge clk) begin : entry_fields
    integer e;

    for (e = 0; e < N; e = e + 1) begin
      if (tp_alloc_valid_t3 && ms_alloc_idx == e[YL2_MSHR_W-1:0]) begin
        ent_src[e]  <= tp_alloc_src_t3;
        ent_opc[e]  <= tp_alloc_opcode_t3;
        ent_gst[e]  <= tp_alloc_gnt_state_t3;
        ent_dir[e]  <= alloc_dir;
        ent_tgt[e]  <= alloc_tgt;
        ent_wbi[e]  <= tp_alloc_wb_idx_t3;
        ent_sop[e]  <= alloc_sop;
        ent_sdat[e] <= alloc_sdat;
        ent_wb[e]   <= tp_alloc_wb_t3;
      end else if (adopt_merge && tp_merge_idx_t3 == e[YL2_MSHR_W-1:0]) begin
        ent_src[e] <= tp_alloc_src_t3;
        ent_opc[e] <= tp_alloc_opcode_t3;
        ent_gst[e] <= YL2_STATE_E;
        ent_dir[e] <= fill_dir(tp_alloc_src_t3, 1'b1, YL2_STATE_E);
      end else if (sn_done_valid && sn_done_idx == e[YL2_MSHR_W-1:0] && kind_trans[e]) begin
        ent_dir[e] <= done_dir;
      end else if (sn_done_valid && sn_done_idx == e[YL2_MSHR_W-1:0] && maint_keeps[e]) begin
        ent_dir[e] <= kept_dir;
      end
    end
  end

endmodule
