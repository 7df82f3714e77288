module yl2_iop_gnt (
    clk,
    rst_n,
    xb_gntd_valid,
    xb_gntd_hdr,
    xb_gntd_data,
    xb_gntd_poison,
    xb_gntd_last,
    xb_gntn_valid,
    xb_gntn_hdr,
    io_gntd_credit,
    io_gntn_credit,
    gd_valid,
    gd_line,
    gd_data,
    gd_poison,
    gd_error,
    gd_beat,
    gd_last,
    gn_valid,
    gn_line,
    gn_error
);

  `include "yl2_defs.vh"

  localparam GNTD_W = YL2_GNT_HDR_W + YL2_DATA_W + 2;
  localparam GNTD_COUNT_W = $clog2(YL2_BEATS * YL2_IO_GNTD_SLOTS + 1);
  localparam GNTN_COUNT_W = $clog2(YL2_GNTN_SLOTS + 1);

  input clk;
  input rst_n;

  // response lanes, one of each kind per bank
  input [YL2_BANKS-1:0] xb_gntd_valid;
  input [YL2_BANKS*YL2_GNT_HDR_W-1:0] xb_gntd_hdr;
  input [YL2_BANKS*YL2_DATA_W-1:0] xb_gntd_data;
  input [YL2_BANKS-1:0] xb_gntd_poison;
  input [YL2_BANKS-1:0] xb_gntd_last;
  input [YL2_BANKS-1:0] xb_gntn_valid;
  input [YL2_BANKS*YL2_GNT_HDR_W-1:0] xb_gntn_hdr;
  output [YL2_BANKS-1:0] io_gntd_credit;
  output [YL2_BANKS-1:0] io_gntn_credit;

  // merged grants, registered
  output reg gd_valid;
  output reg [YL2_LINE_W-1:0] gd_line;
  output reg [YL2_DATA_W-1:0] gd_data;
  output reg gd_poison;
  output reg gd_error;
  output reg gd_beat;
  output reg gd_last;
  output reg gn_valid;
  output reg [YL2_LINE_W-1:0] gn_line;
  output reg gn_error;

  wire [YL2_BANKS-1:0] gntd_head_valid;
  wire [YL2_BANKS*GNTD_W-1:0] gntd_head;
  wire [YL2_BANKS-1:0] gntd_head_last;
  wire [YL2_BANKS-1:0] gntn_head_valid;
  wire [YL2_BANKS*YL2_GNT_HDR_W-1:0] gntn_head;
  wire [YL2_BANKS-1:0] gntd_pop;
  wire [YL2_BANKS-1:0] gntn_pop;

  // grant buffers, counted by the banks, so they never refuse a beat
  genvar b;
  generate
    for (b = 0; b < YL2_BANKS; b = b + 1) begin : gen_bank
      /* verilator lint_off UNUSEDSIGNAL */
      wire gntd_in_ready;
      wire gntn_in_ready;
      wire [GNTD_COUNT_W-1:0] gntd_count;
      wire [GNTN_COUNT_W-1:0] gntn_count;
      /* verilator lint_on UNUSEDSIGNAL */

      yl2_fifo #(
          .WIDTH(GNTD_W),
          .DEPTH(YL2_BEATS * YL2_IO_GNTD_SLOTS)
      ) u_gntd_buf (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(xb_gntd_valid[b]),
          .in_ready(gntd_in_ready),
          .in_data({
            xb_gntd_hdr[b*YL2_GNT_HDR_W+:YL2_GNT_HDR_W],
            xb_gntd_data[b*YL2_DATA_W+:YL2_DATA_W],
            xb_gntd_poison[b],
            xb_gntd_last[b]
          }),
          .out_valid(gntd_head_valid[b]),
          .out_ready(gntd_pop[b]),
          .out_data(gntd_head[b*GNTD_W+:GNTD_W]),
          .count(gntd_count)
      );

      yl2_fifo #(
          .WIDTH(YL2_GNT_HDR_W),
          .DEPTH(YL2_GNTN_SLOTS)
      ) u_gntn_buf (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (xb_gntn_valid[b]),
          .in_ready (gntn_in_ready),
          .in_data  (xb_gntn_hdr[b*YL2_GNT_HDR_W+:YL2_GNT_HDR_W]),
          .out_valid(gntn_head_valid[b]),
          .out_ready(gntn_pop[b]),
          .out_data (gntn_head[b*YL2_GNT_HDR_W+:YL2_GNT_HDR_W]),
          .count    (gntn_count)
      );

      assign gntd_head_last[b] = gntd_head[b*GNTD_W];
      assign io_gntd_credit[b] = gntd_pop[b] && gntd_head_last[b];
      assign io_gntn_credit[b] = gntn_pop[b];
    end
  endgenerate

  // grant-with-data merge, both beats of a message from one bank
  wire [YL2_BANKS-1:0] gntd_arb_grant;
  reg gntd_mid_q;
  reg [YL2_BANKS-1:0] gntd_lock_q;
  wire [YL2_BANKS-1:0] gntd_select = gntd_mid_q ? gntd_lock_q : gntd_arb_grant;
  wire gntd_transfer = |(gntd_select & gntd_head_valid);

  assign gntd_pop = gntd_select & gntd_head_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  wire gntd_arb_valid;
  wire [1:0] gntd_arb_index;
  wire gntn_arb_valid;
  wire [1:0] gntn_arb_index;
  /* verilator lint_on UNUSEDSIGNAL */

  yl2_rr_arb #(
      .N(YL2_BANKS)
  ) u_gntd_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (gntd_head_valid),
      .advance    (gntd_transfer && !gntd_mid_q),
      .grant      (gntd_arb_grant),
      .grant_valid(gntd_arb_valid),
      .grant_idx  (gntd_arb_index)
  );

  reg [GNTD_W-1:0] gntd_beat;
  reg [YL2_GNT_HDR_W-1:0] gntn_hdr;
  integer q;
  always @(*) begin
    gntd_beat = {GNTD_W{1'b0}};
    gntn_hdr  = {YL2_GNT_HDR_W{1'b0}};
    for (q = 0; q < YL2_BANKS; q = q + 1) begin
      gntd_beat = gntd_beat | ({GNTD_W{gntd_select[q]}} & gntd_head[q*GNTD_W+:GNTD_W]);
      gntn_hdr  = gntn_hdr | ({YL2_GNT_HDR_W{gntn_pop[q]}} & gntn_head[q*YL2_GNT_HDR_W+:YL2_GNT_HDR_W]);
    end
  end

  wire [YL2_GNT_HDR_W-1:0] gntd_hdr = gntd_beat[GNTD_W-1-:YL2_GNT_HDR_W];

  // grant-without-data merge, one a cycle
  wire [YL2_BANKS-1:0] gntn_arb_grant;

  assign gntn_pop = gntn_arb_grant;

  yl2_rr_arb #(
      .N(YL2_BANKS)
  ) u_gntn_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (gntn_head_valid),
      .advance    (|gntn_head_valid),
      .grant      (gntn_arb_grant),
      .grant_valid(gntn_arb_valid),
      .grant_idx  (gntn_arb_index)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gntd_mid_q  <= 1'b0;
      gntd_lock_q <= {YL2_BANKS{1'b0}};
      gd_valid    <= 1'b0;
      gd_beat     <= 1'b0;
      gd_last     <= 1'b0;
      gn_valid    <= 1'b0;
    end else begin
      if (gntd_transfer) begin
        gntd_mid_q <= !gntd_beat[0];
        if (!gntd_mid_q) gntd_lock_q <= gntd_arb_grant;
      end
      gd_valid <= gntd_transfer;
      gd_beat  <= gntd_mid_q;
      gd_last  <= gntd_beat[0];
      gn_valid <= |gntn_head_valid;
    end
  end

  always @(posedge clk) begin
    if (gntd_transfer) begin
      gd_line   <= gntd_hdr[YL2_GNT_LINE_LSB+:YL2_LINE_W];
      gd_error  <= gntd_hdr[YL2_GNT_ERROR_BIT];
      gd_data   <= gntd_beat[2+:YL2_DATA_W];
      gd_poison <= gntd_beat[1];
    end
    if (|gntn_head_valid) begin
      gn_line  <= gntn_hdr[YL2_GNT_LINE_LSB+:YL2_LINE_W];
      gn_error <= gntn_hdr[YL2_GNT_ERROR_BIT];
    end
  end

endmodule
