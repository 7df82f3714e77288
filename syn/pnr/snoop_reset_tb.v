`timescale 1ns / 1ps

module snoop_reset_tb;

  parameter SETS = 32;
  parameter RESET_CYCLES = 4;
  parameter CHECK_CYCLES = 50;

  `include "yl2_defs.vh"
  localparam SW = $clog2(SETS);

  reg clk;
  reg rst_n;

  // inputs held idle
  reg ms_snp_valid;
  reg [YL2_MSHR_W-1:0] ms_snp_idx;
  reg [YL2_LINE_W-1:0] ms_snp_line;
  reg [YL2_CORES-1:0] ms_snp_targets;
  reg ms_snp_opcode;
  reg ms_snp_data;
  reg ms_snp_to_wb;
  reg [YL2_WB_W-1:0] ms_snp_wb_idx;
  reg [SW-1:0] ms_snp_set;
  reg [YL2_WAY_W-1:0] ms_snp_way;
  reg ms_snp_forward;
  reg [YL2_GNT_HDR_W-1:0] ms_snp_gnt_hdr;
  reg [YL2_CORES-1:0] xb_snp_credit;
  reg xb_srsp_valid;
  reg [YL2_RSP_HDR_W-1:0] xb_srsp_hdr;
  reg [YL2_DATA_W-1:0] xb_srsp_data;
  reg xb_srsp_poison;
  reg xb_srsp_last;
  reg dt_sdata_free;
  reg tp_gnt_issue_valid_t4;
  reg [YL2_SRC_W-1:0] tp_gnt_issue_dest_t4;
  reg ms_fill_valid;
  reg ms_fill_beat;
  reg ms_fill_forward;
  reg [YL2_GNT_HDR_W-1:0] ms_fill_gnt_hdr;
  reg ms_dreq_valid;
  reg dt_ms_ready;
  reg [YL2_GNT_HDR_W-1:0] ms_dreq_gnt_hdr;
  reg ms_gntn_valid;
  reg tp_gntn_ready;
  reg [YL2_GNT_HDR_W-1:0] ms_gntn_hdr;
  reg dt_gntd_valid;
  reg dt_gntd_last;
  reg [YL2_GNT_HDR_W-1:0] dt_gntd_hdr;
  reg bk_gntn_valid;
  reg [YL2_GNT_HDR_W-1:0] bk_gntn_hdr;

  // control outputs
  wire sn_snp_ready;
  wire sn_done_valid;
  wire bk_snp_valid;
  wire sn_sdata_valid;
  wire sn_wb_valid;
  wire [YL2_CORES-1:0] sn_block_src;

  // data outputs, qualified by a valid
  wire [YL2_MSHR_W-1:0] sn_done_idx;
  wire [YL2_CORES-1:0] sn_done_kept;
  wire sn_done_data;
  wire [YL2_CORES-1:0] bk_snp_targets;
  wire [YL2_SNP_HDR_W-1:0] bk_snp_hdr;
  wire [SW-1:0] sn_sdata_set;
  wire [YL2_WAY_W-1:0] sn_sdata_way;
  wire sn_sdata_beat;
  wire [YL2_DATA_W-1:0] sn_sdata_data;
  wire sn_sdata_poison;
  wire sn_sdata_forward;
  wire [YL2_GNT_HDR_W-1:0] sn_sdata_gnt_hdr;
  wire [YL2_WB_W-1:0] sn_wb_idx;
  wire sn_wb_beat;
  wire [YL2_DATA_W-1:0] sn_wb_data;
  wire sn_wb_poison;

  yl2_snoop u_snoop (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ms_snp_valid         (ms_snp_valid),
      .sn_snp_ready         (sn_snp_ready),
      .ms_snp_idx           (ms_snp_idx),
      .ms_snp_line          (ms_snp_line),
      .ms_snp_targets       (ms_snp_targets),
      .ms_snp_opcode        (ms_snp_opcode),
      .ms_snp_data          (ms_snp_data),
      .ms_snp_to_wb         (ms_snp_to_wb),
      .ms_snp_wb_idx        (ms_snp_wb_idx),
      .ms_snp_set           (ms_snp_set),
      .ms_snp_way           (ms_snp_way),
      .ms_snp_forward       (ms_snp_forward),
      .ms_snp_gnt_hdr       (ms_snp_gnt_hdr),
      .sn_done_valid        (sn_done_valid),
      .sn_done_idx          (sn_done_idx),
      .sn_done_kept         (sn_done_kept),
      .sn_done_data         (sn_done_data),
      .bk_snp_valid         (bk_snp_valid),
      .bk_snp_targets       (bk_snp_targets),
      .bk_snp_hdr           (bk_snp_hdr),
      .xb_snp_credit        (xb_snp_credit),
      .xb_srsp_valid        (xb_srsp_valid),
      .xb_srsp_hdr          (xb_srsp_hdr),
      .xb_srsp_data         (xb_srsp_data),
      .xb_srsp_poison       (xb_srsp_poison),
      .xb_srsp_last         (xb_srsp_last),
      .sn_sdata_valid       (sn_sdata_valid),
      .sn_sdata_set         (sn_sdata_set),
      .sn_sdata_way         (sn_sdata_way),
      .sn_sdata_beat        (sn_sdata_beat),
      .sn_sdata_data        (sn_sdata_data),
      .sn_sdata_poison      (sn_sdata_poison),
      .sn_sdata_forward     (sn_sdata_forward),
      .sn_sdata_gnt_hdr     (sn_sdata_gnt_hdr),
      .dt_sdata_free        (dt_sdata_free),
      .sn_wb_valid          (sn_wb_valid),
      .sn_wb_idx            (sn_wb_idx),
      .sn_wb_beat           (sn_wb_beat),
      .sn_wb_data           (sn_wb_data),
      .sn_wb_poison         (sn_wb_poison),
      .tp_gnt_issue_valid_t4(tp_gnt_issue_valid_t4),
      .tp_gnt_issue_dest_t4 (tp_gnt_issue_dest_t4),
      .ms_fill_valid        (ms_fill_valid),
      .ms_fill_beat         (ms_fill_beat),
      .ms_fill_forward      (ms_fill_forward),
      .ms_fill_gnt_hdr      (ms_fill_gnt_hdr),
      .ms_dreq_valid        (ms_dreq_valid),
      .dt_ms_ready          (dt_ms_ready),
      .ms_dreq_gnt_hdr      (ms_dreq_gnt_hdr),
      .ms_gntn_valid        (ms_gntn_valid),
      .tp_gntn_ready        (tp_gntn_ready),
      .ms_gntn_hdr          (ms_gntn_hdr),
      .dt_gntd_valid        (dt_gntd_valid),
      .dt_gntd_last         (dt_gntd_last),
      .dt_gntd_hdr          (dt_gntd_hdr),
      .bk_gntn_valid        (bk_gntn_valid),
      .bk_gntn_hdr          (bk_gntn_hdr),
      .sn_block_src         (sn_block_src)
  );

  always #1 clk = ~clk;

  wire [YL2_CORES+4:0] control = {
    sn_snp_ready, sn_done_valid, bk_snp_valid, sn_sdata_valid, sn_wb_valid, sn_block_src
  };

  integer cycle;
  integer errors;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    errors = 0;
    {ms_snp_valid, ms_snp_idx, ms_snp_line, ms_snp_targets, ms_snp_opcode, ms_snp_data,
     ms_snp_to_wb, ms_snp_wb_idx, ms_snp_set, ms_snp_way, ms_snp_forward, ms_snp_gnt_hdr} = 0;
    {xb_snp_credit, xb_srsp_valid, xb_srsp_hdr, xb_srsp_data, xb_srsp_poison, xb_srsp_last} = 0;
    {dt_sdata_free, tp_gnt_issue_valid_t4, tp_gnt_issue_dest_t4} = 0;
    {ms_fill_valid, ms_fill_beat, ms_fill_forward, ms_fill_gnt_hdr} = 0;
    {ms_dreq_valid, dt_ms_ready, ms_dreq_gnt_hdr, ms_gntn_valid, tp_gntn_ready, ms_gntn_hdr} = 0;
    {dt_gntd_valid, dt_gntd_last, dt_gntd_hdr, bk_gntn_valid, bk_gntn_hdr} = 0;

    // The reset is released away from the clock edge, as a synchronizer would.
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10) $display("FAIL cycle %0d after reset: control outputs %b", cycle, control);
      end
    end

    if (errors == 0) $display("PASS control outputs known for %0d cycles after reset", CHECK_CYCLES);
    else $display("FAIL %0d cycles with an unknown control output", errors);
    $finish;
  end

endmodule
