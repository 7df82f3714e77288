module yl2_snoop #(
    parameter SETS = 512
) (
    clk,
    rst_n,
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
    bk_snp_valid,
    bk_snp_targets,
    bk_snp_hdr,
    xb_snp_credit,
    xb_srsp_valid,
    xb_srsp_hdr,
    xb_srsp_data,
    xb_srsp_poison,
    xb_srsp_last,
    sn_sdata_valid,
    sn_sdata_set,
    sn_sdata_way,
    sn_sdata_beat,
    sn_sdata_data,
    sn_sdata_poison,
    sn_sdata_forward,
    sn_sdata_gnt_hdr,
    dt_sdata_free,
    sn_wb_valid,
    sn_wb_idx,
    sn_wb_beat,
    sn_wb_data,
    sn_wb_poison,
    tp_gnt_issue_valid_t4,
    tp_gnt_issue_dest_t4,
    ms_fill_valid,
    ms_fill_beat,
    ms_fill_forward,
    ms_fill_gnt_hdr,
    ms_dreq_valid,
    dt_ms_ready,
    ms_dreq_gnt_hdr,
    ms_gntn_valid,
    tp_gntn_ready,
    ms_gntn_hdr,
    dt_gntd_valid,
    dt_gntd_last,
    dt_gntd_hdr,
    bk_gntn_valid,
    bk_gntn_hdr,
    sn_block_src
);

  // the shared constants are included whole, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SW = $clog2(SETS);
  localparam SLOTS = 8;
  localparam SLOT_W = 3;
  localparam SDATA_BUFS = 4;
  localparam SDATA_W = 3;
  localparam GNT_OUT_W = 4;
  localparam GNT_HIGH_W = YL2_GNT_HDR_W - YL2_LINE_W;
  localparam [SDATA_W-1:0] SDATA_FULL = SDATA_BUFS;

  input clk;
  input rst_n;

  // snoop requests from the mshr
  input ms_snp_valid;
  output sn_snp_ready;
  input [YL2_MSHR_W-1:0] ms_snp_idx;
  input [YL2_LINE_W-1:0] ms_snp_line;
  input [YL2_CORES-1:0] ms_snp_targets;
  input ms_snp_opcode;
  input ms_snp_data;
  input ms_snp_to_wb;
  input [YL2_WB_W-1:0] ms_snp_wb_idx;
  input [SW-1:0] ms_snp_set;
  input [YL2_WAY_W-1:0] ms_snp_way;
  input ms_snp_forward;

  // the grant line is the snooped line, so only the upper header fields are kept
  /* verilator lint_off UNUSEDSIGNAL */
  input [YL2_GNT_HDR_W-1:0] ms_snp_gnt_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg sn_done_valid;
  output reg [YL2_MSHR_W-1:0] sn_done_idx;
  output reg [YL2_CORES-1:0] sn_done_kept;
  output reg sn_done_data;

  // snoop and snoop response lanes
  output reg bk_snp_valid;
  output reg [YL2_CORES-1:0] bk_snp_targets;
  output reg [YL2_SNP_HDR_W-1:0] bk_snp_hdr;
  input [YL2_CORES-1:0] xb_snp_credit;
  input xb_srsp_valid;
  input [YL2_RSP_HDR_W-1:0] xb_srsp_hdr;
  input [YL2_DATA_W-1:0] xb_srsp_data;
  input xb_srsp_poison;
  input xb_srsp_last;

  // dirty data
  output reg sn_sdata_valid;
  output reg [SW-1:0] sn_sdata_set;
  output reg [YL2_WAY_W-1:0] sn_sdata_way;
  output reg sn_sdata_beat;
  output reg [YL2_DATA_W-1:0] sn_sdata_data;
  output reg sn_sdata_poison;
  output reg sn_sdata_forward;
  output reg [YL2_GNT_HDR_W-1:0] sn_sdata_gnt_hdr;
  input dt_sdata_free;
  output reg sn_wb_valid;
  output reg [YL2_WB_W-1:0] sn_wb_idx;
  output reg sn_wb_beat;
  output reg [YL2_DATA_W-1:0] sn_wb_data;
  output reg sn_wb_poison;

  // grants issued and departed, of which only the destination field is used
  /* verilator lint_off UNUSEDSIGNAL */
  input tp_gnt_issue_valid_t4;
  input [YL2_SRC_W-1:0] tp_gnt_issue_dest_t4;
  input ms_fill_valid;
  input ms_fill_beat;
  input ms_fill_forward;
  input [YL2_GNT_HDR_W-1:0] ms_fill_gnt_hdr;
  input ms_dreq_valid;
  input dt_ms_ready;
  input [YL2_GNT_HDR_W-1:0] ms_dreq_gnt_hdr;
  input ms_gntn_valid;
  input tp_gntn_ready;
  input [YL2_GNT_HDR_W-1:0] ms_gntn_hdr;
  input dt_gntd_valid;
  input dt_gntd_last;
  input [YL2_GNT_HDR_W-1:0] dt_gntd_hdr;
  input bk_gntn_valid;
  input [YL2_GNT_HDR_W-1:0] bk_gntn_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  output [YL2_CORES-1:0] sn_block_src;

  function automatic [YL2_CORES-1:0] dest_bit;
    input valid;
    input [YL2_SRC_W-1:0] dest;
    begin
      dest_bit = {YL2_CORES{1'b0}};
      if (valid && dest < YL2_CORES) dest_bit[dest[YL2_CORE_W-1:0]] = 1'b1;
    end
  endfunction


  // grant issue and departure per core
  wire [YL2_CORES-1:0] issue_t4 = dest_bit(tp_gnt_issue_valid_t4, tp_gnt_issue_dest_t4);
  wire [YL2_CORES-1:0] issue_fill = dest_bit(
      ms_fill_valid && ms_fill_forward && !ms_fill_beat,
      ms_fill_gnt_hdr[YL2_GNT_DEST_LSB+:YL2_SRC_W]
  );
  wire [YL2_CORES-1:0] issue_dreq = dest_bit(
      ms_dreq_valid && dt_ms_ready, ms_dreq_gnt_hdr[YL2_GNT_DEST_LSB+:YL2_SRC_W]
  );
  wire [YL2_CORES-1:0] issue_gntn = dest_bit(
      ms_gntn_valid && tp_gntn_ready, ms_gntn_hdr[YL2_GNT_DEST_LSB+:YL2_SRC_W]
  );
  wire [YL2_CORES-1:0] issue_sdata = dest_bit(
      sn_sdata_valid && sn_sdata_forward && !sn_sdata_beat,
      sn_sdata_gnt_hdr[YL2_GNT_DEST_LSB+:YL2_SRC_W]
  );
  wire [YL2_CORES-1:0] depart_gntd = dest_bit(
      dt_gntd_valid && dt_gntd_last, dt_gntd_hdr[YL2_GNT_DEST_LSB+:YL2_SRC_W]
  );
  wire [YL2_CORES-1:0] depart_gntn = dest_bit(
      bk_gntn_valid, bk_gntn_hdr[YL2_GNT_DEST_LSB+:YL2_SRC_W]
  );

  reg [GNT_OUT_W-1:0] gnt_out_q[0:YL2_CORES-1];
  reg [GNT_OUT_W-1:0] gnt_out_next[0:YL2_CORES-1];
  reg [GNT_OUT_W-1:0] departs[0:YL2_CORES-1];

  always @(*) begin : grant_count
    integer c;

    for (c = 0; c < YL2_CORES; c = c + 1) begin
      departs[c] = {{(GNT_OUT_W - 1) {1'b0}}, depart_gntd[c]} +
          {{(GNT_OUT_W - 1) {1'b0}}, depart_gntn[c]};
      gnt_out_next[c] = gnt_out_q[c] + {{(GNT_OUT_W - 1) {1'b0}}, issue_t4[c]} +
          {{(GNT_OUT_W - 1) {1'b0}}, issue_fill[c]} + {{(GNT_OUT_W - 1) {1'b0}}, issue_dreq[c]} +
          {{(GNT_OUT_W - 1) {1'b0}}, issue_gntn[c]} + {{(GNT_OUT_W - 1) {1'b0}}, issue_sdata[c]} -
          departs[c];
    end
  end

  always @(posedge clk or negedge rst_n) begin : grant_count_regs
    integer c;

    if (!rst_n) begin
      for (c = 0; c < YL2_CORES; c = c + 1) gnt_out_q[c] <= {GNT_OUT_W{1'b0}};
    end else begin
      for (c = 0; c < YL2_CORES; c = c + 1) gnt_out_q[c] <= gnt_out_next[c];
    end
  end

  // snoop at the head, waiting for order, credits, a data buffer and a slot
  reg head_valid_q;
  reg [YL2_MSHR_W-1:0] head_idx_q;
  reg [YL2_LINE_W-1:0] head_line_q;
  reg [YL2_CORES-1:0] head_targets_q;
  reg head_opcode_q;
  reg head_data_q;
  reg head_to_wb_q;
  reg [YL2_WB_W-1:0] head_wb_idx_q;
  reg [SW-1:0] head_set_q;
  reg [YL2_WAY_W-1:0] head_way_q;
  reg head_forward_q;
  reg [GNT_HIGH_W-1:0] head_gnt_high_q;

  wire [YL2_CORES-1:0] snp_avail;
  reg [SDATA_W-1:0] sdata_count_q;
  reg [SLOTS-1:0] slot_valid_q;

  // A snoop waits until its targets have no grant of this bank in flight,
  // because data grants can leave out of issue order. T0 stops picking the
  // targets' requests meanwhile, so the wait is bounded.
  reg order_ok;
  always @(*) begin : order_check
    integer c;

    order_ok = 1'b1;
    for (c = 0; c < YL2_CORES; c = c + 1) begin
      if (head_targets_q[c] && gnt_out_next[c] != {GNT_OUT_W{1'b0}}) order_ok = 1'b0;
    end
  end

  assign sn_block_src = (head_valid_q && !order_ok) ? head_targets_q : {YL2_CORES{1'b0}};

  wire head_sdata = head_data_q && !head_to_wb_q;
  wire credit_ok = &(~head_targets_q | snp_avail);
  wire sdata_ok = !head_sdata || sdata_count_q != {SDATA_W{1'b0}};
  wire slot_ok = !(&slot_valid_q);
  wire head_send = head_valid_q && order_ok && credit_ok && sdata_ok && slot_ok;
  wire head_load = ms_snp_valid && sn_snp_ready;

  assign sn_snp_ready = !head_valid_q || head_send;

  always @(posedge clk or negedge rst_n) begin : head_state
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else begin
      if (head_load) head_valid_q <= 1'b1;
      else if (head_send) head_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      head_idx_q <= ms_snp_idx;
      head_line_q <= ms_snp_line;
      head_targets_q <= ms_snp_targets;
      head_opcode_q <= ms_snp_opcode;
      head_data_q <= ms_snp_data;
      head_to_wb_q <= ms_snp_to_wb;
      head_wb_idx_q <= ms_snp_wb_idx;
      head_set_q <= ms_snp_set;
      head_way_q <= ms_snp_way;
      head_forward_q <= ms_snp_forward;
      head_gnt_high_q <= ms_snp_gnt_hdr[YL2_GNT_HDR_W-1:YL2_LINE_W];
    end
  end

  // snoop credits
  genvar g;
  generate
    for (g = 0; g < YL2_CORES; g = g + 1) begin : gen_credit
      /* verilator lint_off UNUSEDSIGNAL */
      wire [$clog2(YL2_SNP_SLOTS+1)-1:0] count;
      /* verilator lint_on UNUSEDSIGNAL */
      yl2_credit #(
          .MAX(YL2_SNP_SLOTS)
      ) u_credit (
          .clk  (clk),
          .rst_n(rst_n),
          .take (head_send && head_targets_q[g]),
          .give (xb_snp_credit[g]),
          .avail(snp_avail[g]),
          .count(count)
      );
    end
  endgenerate

  // snoop lane
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_snp_valid <= 1'b0;
    end else begin
      bk_snp_valid <= head_send;
    end
  end

  always @(posedge clk) begin
    if (head_send) begin
      bk_snp_targets <= head_targets_q;
      bk_snp_hdr <= {head_opcode_q, head_line_q};
    end
  end

  // slots of snoops in flight
  reg [YL2_MSHR_W-1:0] slot_idx_q[0:SLOTS-1];
  reg [YL2_LINE_W-1:0] slot_line_q[0:SLOTS-1];
  reg [YL2_CORES-1:0] slot_pending_q[0:SLOTS-1];
  reg [YL2_CORES-1:0] slot_kept_q[0:SLOTS-1];
  reg [SLOTS-1:0] slot_data_q;
  reg [SLOTS-1:0] slot_sdata_q;
  reg [SLOTS-1:0] slot_to_wb_q;
  reg [SLOTS-1:0] slot_forward_q;
  reg [YL2_WB_W-1:0] slot_wb_idx_q[0:SLOTS-1];
  reg [SW-1:0] slot_set_q[0:SLOTS-1];
  reg [YL2_WAY_W-1:0] slot_way_q[0:SLOTS-1];
  reg [GNT_HIGH_W-1:0] slot_gnt_high_q[0:SLOTS-1];

  reg [SLOT_W-1:0] free_slot;
  always @(*) begin : free_slot_search
    integer s;

    free_slot = {SLOT_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (!slot_valid_q[s]) free_slot = s[SLOT_W-1:0];
    end
  end

  // responses, registered on arrival
  reg r_valid_q;
  reg [YL2_RSP_HDR_W-1:0] r_hdr_q;
  reg [YL2_DATA_W-1:0] r_data_q;
  reg r_poison_q;
  reg r_last_q;
  reg r_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_beat_q  <= 1'b0;
    end else begin
      r_valid_q <= xb_srsp_valid;
      if (r_valid_q) r_beat_q <= !r_last_q;
    end
  end

  always @(posedge clk) begin
    if (xb_srsp_valid) begin
      r_hdr_q <= xb_srsp_hdr;
      r_data_q <= xb_srsp_data;
      r_poison_q <= xb_srsp_poison;
      r_last_q <= xb_srsp_last;
    end
  end

  wire [YL2_LINE_W-1:0] r_line = r_hdr_q[YL2_RSP_LINE_LSB+:YL2_LINE_W];
  wire r_state = r_hdr_q[YL2_RSP_STATE_BIT];
  wire r_has_data = r_hdr_q[YL2_RSP_DATA_BIT];
  wire [YL2_CORE_W-1:0] r_src = r_hdr_q[YL2_RSP_SRC_LSB+:YL2_CORE_W];

  reg [SLOTS-1:0] r_match;
  reg [SLOT_W-1:0] r_slot;
  always @(*) begin : response_match
    integer s;

    r_slot = {SLOT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      r_match[s] = slot_valid_q[s] && slot_line_q[s] == r_line;
      if (r_match[s]) r_slot = r_slot | s[SLOT_W-1:0];
    end
  end

  wire r_hit = r_valid_q && |r_match;
  wire r_end = r_hit && r_last_q;
  wire [YL2_CORES-1:0] r_src_bit = dest_bit(1'b1, {1'b0, r_src});
  wire [YL2_CORES-1:0] r_pending = slot_pending_q[r_slot] & ~r_src_bit;
  wire [YL2_CORES-1:0] r_kept = slot_kept_q[r_slot] | (r_state ? r_src_bit : {YL2_CORES{1'b0}});
  wire r_data_seen = slot_data_q[r_slot] || r_has_data;
  wire r_done = r_end && r_pending == {YL2_CORES{1'b0}};
  wire r_release = r_done && slot_sdata_q[r_slot] && !r_data_seen;
  wire r_wb_beat = r_hit && r_has_data && slot_to_wb_q[r_slot];
  wire r_sdata_beat = r_hit && r_has_data && !slot_to_wb_q[r_slot];

  always @(posedge clk or negedge rst_n) begin : slot_progress
    integer s;

    if (!rst_n) begin
      slot_valid_q <= {SLOTS{1'b0}};
      slot_data_q <= {SLOTS{1'b0}};
      slot_sdata_q <= {SLOTS{1'b0}};
      slot_forward_q <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_pending_q[s] <= {YL2_CORES{1'b0}};
        slot_kept_q[s] <= {YL2_CORES{1'b0}};
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (head_send && free_slot == s[SLOT_W-1:0]) begin
          slot_valid_q[s] <= 1'b1;
          slot_data_q[s] <= 1'b0;
          slot_sdata_q[s] <= head_sdata;
          slot_forward_q[s] <= head_forward_q;
          slot_pending_q[s] <= head_targets_q;
          slot_kept_q[s] <= {YL2_CORES{1'b0}};
        end else if (r_end && r_slot == s[SLOT_W-1:0]) begin
          slot_valid_q[s] <= !r_done;
          slot_pending_q[s] <= r_pending;
          slot_kept_q[s] <= r_kept;
          slot_data_q[s] <= r_data_seen;

          // only the first dirty response is forwarded
          if (r_has_data) slot_forward_q[s] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin : slot_fields
    integer s;

    for (s = 0; s < SLOTS; s = s + 1) begin
      if (head_send && free_slot == s[SLOT_W-1:0]) begin
        slot_idx_q[s] <= head_idx_q;
        slot_line_q[s] <= head_line_q;
        slot_to_wb_q[s] <= head_to_wb_q;
        slot_wb_idx_q[s] <= head_wb_idx_q;
        slot_set_q[s] <= head_set_q;
        slot_way_q[s] <= head_way_q;
        slot_gnt_high_q[s] <= head_gnt_high_q;
      end
    end
  end

  // snoop data buffers in yl2_data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sdata_count_q <= SDATA_FULL;
    end else begin
      sdata_count_q <= sdata_count_q - {{(SDATA_W - 1) {1'b0}}, head_send && head_sdata} +
          {{(SDATA_W - 1) {1'b0}}, dt_sdata_free} + {{(SDATA_W - 1) {1'b0}}, r_release};
    end
  end

  // data routing and completion
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_sdata_valid <= 1'b0;
      sn_wb_valid <= 1'b0;
      sn_done_valid <= 1'b0;
    end else begin
      sn_sdata_valid <= r_sdata_beat;
      sn_wb_valid <= r_wb_beat;
      sn_done_valid <= r_done;
    end
  end

  always @(posedge clk) begin
    if (r_sdata_beat) begin
      sn_sdata_set <= slot_set_q[r_slot];
      sn_sdata_way <= slot_way_q[r_slot];
      sn_sdata_beat <= r_beat_q;
      sn_sdata_data <= r_data_q;
      sn_sdata_poison <= r_poison_q;
      sn_sdata_forward <= slot_forward_q[r_slot];
      sn_sdata_gnt_hdr <= {slot_gnt_high_q[r_slot], slot_line_q[r_slot]};
    end
    if (r_wb_beat) begin
      sn_wb_idx <= slot_wb_idx_q[r_slot];
      sn_wb_beat <= r_beat_q;
      sn_wb_data <= r_data_q;
      sn_wb_poison <= r_poison_q;
    end
    if (r_done) begin
      sn_done_idx  <= slot_idx_q[r_slot];
      sn_done_kept <= r_kept;
      sn_done_data <= r_data_seen;
    end
  end

endmodule
