module yl2_xbar (
    clk,
    rst_n,
    src_req_valid,
    src_req_ready,
    src_req_bank,
    src_req_hdr,
    src_req_data,
    src_req_mask,
    src_req_poison,
    src_req_last,
    src_req_credit,
    src_evict_valid,
    src_evict_ready,
    src_evict_bank,
    src_evict_hdr,
    src_evict_data,
    src_evict_poison,
    src_evict_last,
    src_evict_credit,
    src_srsp_valid,
    src_srsp_ready,
    src_srsp_bank,
    src_srsp_hdr,
    src_srsp_data,
    src_srsp_poison,
    src_srsp_last,
    dst_snp_credit,
    dst_gntd_credit,
    dst_gntn_credit,
    dst_snp_valid,
    dst_snp_hdr,
    dst_gntd_valid,
    dst_gntd_hdr,
    dst_gntd_data,
    dst_gntd_poison,
    dst_gntd_last,
    dst_gntn_valid,
    dst_gntn_hdr,
    xb_req_valid,
    xb_req_hdr,
    xb_req_data,
    xb_req_mask,
    xb_req_poison,
    xb_req_last,
    xb_evict_valid,
    xb_evict_hdr,
    xb_evict_data,
    xb_evict_poison,
    xb_evict_last,
    xb_srsp_valid,
    xb_srsp_hdr,
    xb_srsp_data,
    xb_srsp_poison,
    xb_srsp_last,
    xb_snp_credit,
    xb_gntd_credit,
    xb_gntn_credit,
    bk_req_credit,
    bk_evict_credit,
    bk_snp_valid,
    bk_snp_targets,
    bk_snp_hdr,
    bk_gntd_valid,
    bk_gntd_hdr,
    bk_gntd_data,
    bk_gntd_poison,
    bk_gntd_last,
    bk_gntn_valid,
    bk_gntn_hdr
);

  `include "yl2_defs.vh"

  localparam REQ_W = YL2_REQ_HDR_W + YL2_DATA_W + YL2_STRB_W + 1;
  localparam EVICT_W = YL2_REQ_HDR_W + YL2_DATA_W + 1;
  localparam SRSP_W = YL2_RSP_HDR_W + YL2_DATA_W + 1;
  localparam GNTD_W = YL2_GNT_HDR_W + YL2_DATA_W + 2;

  input clk;
  input rst_n;

  // request lane, every source
  input [YL2_SRCS-1:0] src_req_valid;
  output [YL2_SRCS-1:0] src_req_ready;
  input [YL2_SRCS*YL2_BANK_W-1:0] src_req_bank;
  input [YL2_SRCS*YL2_REQ_HDR_W-1:0] src_req_hdr;
  input [YL2_SRCS*YL2_DATA_W-1:0] src_req_data;
  input [YL2_SRCS*YL2_STRB_W-1:0] src_req_mask;
  input [YL2_SRCS-1:0] src_req_poison;
  input [YL2_SRCS-1:0] src_req_last;
  output [YL2_SRCS*YL2_BANKS-1:0] src_req_credit;

  // eviction lane, cores
  input [YL2_CORES-1:0] src_evict_valid;
  output [YL2_CORES-1:0] src_evict_ready;
  input [YL2_CORES*YL2_BANK_W-1:0] src_evict_bank;
  input [YL2_CORES*YL2_REQ_HDR_W-1:0] src_evict_hdr;
  input [YL2_CORES*YL2_DATA_W-1:0] src_evict_data;
  input [YL2_CORES-1:0] src_evict_poison;
  input [YL2_CORES-1:0] src_evict_last;
  output [YL2_CORES*YL2_BANKS-1:0] src_evict_credit;

  // snoop response lane, cores
  input [YL2_CORES-1:0] src_srsp_valid;
  output [YL2_CORES-1:0] src_srsp_ready;
  input [YL2_CORES*YL2_BANK_W-1:0] src_srsp_bank;
  input [YL2_CORES*YL2_RSP_HDR_W-1:0] src_srsp_hdr;
  input [YL2_CORES*YL2_DATA_W-1:0] src_srsp_data;
  input [YL2_CORES-1:0] src_srsp_poison;
  input [YL2_CORES-1:0] src_srsp_last;

  // buffer places freed at the destinations
  input [YL2_CORES*YL2_BANKS-1:0] dst_snp_credit;
  input [YL2_SRCS*YL2_BANKS-1:0] dst_gntd_credit;
  input [YL2_SRCS*YL2_BANKS-1:0] dst_gntn_credit;

  // response lanes, valid per destination and bank, payload per bank
  output [YL2_CORES*YL2_BANKS-1:0] dst_snp_valid;
  output [YL2_BANKS*YL2_SNP_HDR_W-1:0] dst_snp_hdr;
  output [YL2_SRCS*YL2_BANKS-1:0] dst_gntd_valid;
  output [YL2_BANKS*YL2_GNT_HDR_W-1:0] dst_gntd_hdr;
  output [YL2_BANKS*YL2_DATA_W-1:0] dst_gntd_data;
  output [YL2_BANKS-1:0] dst_gntd_poison;
  output [YL2_BANKS-1:0] dst_gntd_last;
  output [YL2_SRCS*YL2_BANKS-1:0] dst_gntn_valid;
  output [YL2_BANKS*YL2_GNT_HDR_W-1:0] dst_gntn_hdr;

  // bank inputs
  output [YL2_BANKS-1:0] xb_req_valid;
  output [YL2_BANKS*YL2_REQ_HDR_W-1:0] xb_req_hdr;
  output [YL2_BANKS*YL2_DATA_W-1:0] xb_req_data;
  output [YL2_BANKS*YL2_STRB_W-1:0] xb_req_mask;
  output [YL2_BANKS-1:0] xb_req_poison;
  output [YL2_BANKS-1:0] xb_req_last;
  output [YL2_BANKS-1:0] xb_evict_valid;
  output [YL2_BANKS*YL2_REQ_HDR_W-1:0] xb_evict_hdr;
  output [YL2_BANKS*YL2_DATA_W-1:0] xb_evict_data;
  output [YL2_BANKS-1:0] xb_evict_poison;
  output [YL2_BANKS-1:0] xb_evict_last;
  output [YL2_BANKS-1:0] xb_srsp_valid;
  output [YL2_BANKS*YL2_RSP_HDR_W-1:0] xb_srsp_hdr;
  output [YL2_BANKS*YL2_DATA_W-1:0] xb_srsp_data;
  output [YL2_BANKS-1:0] xb_srsp_poison;
  output [YL2_BANKS-1:0] xb_srsp_last;
  output [YL2_BANKS*YL2_CORES-1:0] xb_snp_credit;
  output [YL2_BANKS*YL2_SRCS-1:0] xb_gntd_credit;
  output [YL2_BANKS*YL2_SRCS-1:0] xb_gntn_credit;

  // bank outputs
  input [YL2_BANKS*YL2_SRCS-1:0] bk_req_credit;
  input [YL2_BANKS*YL2_CORES-1:0] bk_evict_credit;
  input [YL2_BANKS-1:0] bk_snp_valid;
  input [YL2_BANKS*YL2_CORES-1:0] bk_snp_targets;
  input [YL2_BANKS*YL2_SNP_HDR_W-1:0] bk_snp_hdr;
  input [YL2_BANKS-1:0] bk_gntd_valid;
  input [YL2_BANKS*YL2_GNT_HDR_W-1:0] bk_gntd_hdr;
  input [YL2_BANKS*YL2_DATA_W-1:0] bk_gntd_data;
  input [YL2_BANKS-1:0] bk_gntd_poison;
  input [YL2_BANKS-1:0] bk_gntd_last;
  input [YL2_BANKS-1:0] bk_gntn_valid;
  input [YL2_BANKS*YL2_GNT_HDR_W-1:0] bk_gntn_hdr;

  wire [YL2_SRCS*REQ_W-1:0] req_payload;
  wire [YL2_BANKS*REQ_W-1:0] req_bank_payload;
  wire [YL2_CORES*EVICT_W-1:0] evict_payload;
  wire [YL2_BANKS*EVICT_W-1:0] evict_bank_payload;
  wire [YL2_CORES*SRSP_W-1:0] srsp_payload;
  wire [YL2_BANKS*SRSP_W-1:0] srsp_bank_payload;

  genvar s;
  genvar b;

  // request side payloads
  generate
    for (s = 0; s < YL2_SRCS; s = s + 1) begin : gen_src
      assign req_payload[s*REQ_W+:REQ_W] = {
        src_req_hdr[s*YL2_REQ_HDR_W+:YL2_REQ_HDR_W],
        src_req_data[s*YL2_DATA_W+:YL2_DATA_W],
        src_req_mask[s*YL2_STRB_W+:YL2_STRB_W],
        src_req_poison[s]
      };
    end

    for (s = 0; s < YL2_CORES; s = s + 1) begin : gen_core
      assign evict_payload[s*EVICT_W+:EVICT_W] = {
        src_evict_hdr[s*YL2_REQ_HDR_W+:YL2_REQ_HDR_W],
        src_evict_data[s*YL2_DATA_W+:YL2_DATA_W],
        src_evict_poison[s]
      };
      assign srsp_payload[s*SRSP_W+:SRSP_W] = {
        src_srsp_hdr[s*YL2_RSP_HDR_W+:YL2_RSP_HDR_W],
        src_srsp_data[s*YL2_DATA_W+:YL2_DATA_W],
        src_srsp_poison[s]
      };
    end
  endgenerate

  yl2_xbar_lane #(
      .SRCS (YL2_SRCS),
      .BANKS(YL2_BANKS),
      .WIDTH(REQ_W)
  ) u_req_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .src_valid   (src_req_valid),
      .src_ready   (src_req_ready),
      .src_bank    (src_req_bank),
      .src_payload (req_payload),
      .src_last    (src_req_last),
      .bank_valid  (xb_req_valid),
      .bank_payload(req_bank_payload),
      .bank_last   (xb_req_last)
  );

  yl2_xbar_lane #(
      .SRCS (YL2_CORES),
      .BANKS(YL2_BANKS),
      .WIDTH(EVICT_W)
  ) u_evict_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .src_valid   (src_evict_valid),
      .src_ready   (src_evict_ready),
      .src_bank    (src_evict_bank),
      .src_payload (evict_payload),
      .src_last    (src_evict_last),
      .bank_valid  (xb_evict_valid),
      .bank_payload(evict_bank_payload),
      .bank_last   (xb_evict_last)
  );

  yl2_xbar_lane #(
      .SRCS (YL2_CORES),
      .BANKS(YL2_BANKS),
      .WIDTH(SRSP_W)
  ) u_srsp_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .src_valid   (src_srsp_valid),
      .src_ready   (src_srsp_ready),
      .src_bank    (src_srsp_bank),
      .src_payload (srsp_payload),
      .src_last    (src_srsp_last),
      .bank_valid  (xb_srsp_valid),
      .bank_payload(srsp_bank_payload),
      .bank_last   (xb_srsp_last)
  );

  generate
    for (b = 0; b < YL2_BANKS; b = b + 1) begin : gen_bank
      reg  [    YL2_CORES-1:0] snp_valid_q;
      reg  [YL2_SNP_HDR_W-1:0] snp_hdr_q;
      reg  [     YL2_SRCS-1:0] gntd_valid_q;
      reg  [       GNTD_W-1:0] gntd_q;
      reg  [     YL2_SRCS-1:0] gntn_valid_q;
      reg  [YL2_GNT_HDR_W-1:0] gntn_hdr_q;
      reg  [     YL2_SRCS-1:0] req_credit_q;
      reg  [    YL2_CORES-1:0] evict_credit_q;
      reg  [    YL2_CORES-1:0] snp_credit_q;
      reg  [     YL2_SRCS-1:0] gntd_credit_q;
      reg  [     YL2_SRCS-1:0] gntn_credit_q;
      wire [     YL2_SRCS-1:0] gntd_dest;
      wire [     YL2_SRCS-1:0] gntn_dest;
      wire [    YL2_CORES-1:0] snp_credit;
      wire [     YL2_SRCS-1:0] gntd_credit;
      wire [     YL2_SRCS-1:0] gntn_credit;

      // request side to the bank
      assign {xb_req_hdr[b*YL2_REQ_HDR_W+:YL2_REQ_HDR_W],
              xb_req_data[b*YL2_DATA_W+:YL2_DATA_W],
              xb_req_mask[b*YL2_STRB_W+:YL2_STRB_W],
              xb_req_poison[b]} = req_bank_payload[b*REQ_W+:REQ_W];
      assign {xb_evict_hdr[b*YL2_REQ_HDR_W+:YL2_REQ_HDR_W],
              xb_evict_data[b*YL2_DATA_W+:YL2_DATA_W],
              xb_evict_poison[b]} = evict_bank_payload[b*EVICT_W+:EVICT_W];
      assign {xb_srsp_hdr[b*YL2_RSP_HDR_W+:YL2_RSP_HDR_W],
              xb_srsp_data[b*YL2_DATA_W+:YL2_DATA_W],
              xb_srsp_poison[b]} = srsp_bank_payload[b*SRSP_W+:SRSP_W];

      // destination decode
      for (s = 0; s < YL2_SRCS; s = s + 1) begin : gen_dest
        localparam [YL2_SRC_W-1:0] DEST_ID = s;
        assign gntd_dest[s] = bk_gntd_valid[b] &&
            (bk_gntd_hdr[b*YL2_GNT_HDR_W+YL2_GNT_DEST_LSB+:YL2_SRC_W] == DEST_ID);
        assign gntn_dest[s] = bk_gntn_valid[b] &&
            (bk_gntn_hdr[b*YL2_GNT_HDR_W+YL2_GNT_DEST_LSB+:YL2_SRC_W] == DEST_ID);
        assign gntd_credit[s] = dst_gntd_credit[s*YL2_BANKS+b];
        assign gntn_credit[s] = dst_gntn_credit[s*YL2_BANKS+b];
      end

      for (s = 0; s < YL2_CORES; s = s + 1) begin : gen_core_credit
        assign snp_credit[s] = dst_snp_credit[s*YL2_BANKS+b];
      end

      // response stage, one register on every lane
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          snp_valid_q    <= {YL2_CORES{1'b0}};
          gntd_valid_q   <= {YL2_SRCS{1'b0}};
          gntn_valid_q   <= {YL2_SRCS{1'b0}};
          req_credit_q   <= {YL2_SRCS{1'b0}};
          evict_credit_q <= {YL2_CORES{1'b0}};
          snp_credit_q   <= {YL2_CORES{1'b0}};
          gntd_credit_q  <= {YL2_SRCS{1'b0}};
          gntn_credit_q  <= {YL2_SRCS{1'b0}};
        end else begin
          snp_valid_q    <= {YL2_CORES{bk_snp_valid[b]}} & bk_snp_targets[b*YL2_CORES+:YL2_CORES];
          gntd_valid_q   <= gntd_dest;
          gntn_valid_q   <= gntn_dest;
          req_credit_q   <= bk_req_credit[b*YL2_SRCS+:YL2_SRCS];
          evict_credit_q <= bk_evict_credit[b*YL2_CORES+:YL2_CORES];
          snp_credit_q   <= snp_credit;
          gntd_credit_q  <= gntd_credit;
          gntn_credit_q  <= gntn_credit;
        end
      end

      always @(posedge clk) begin
        if (bk_snp_valid[b]) snp_hdr_q <= bk_snp_hdr[b*YL2_SNP_HDR_W+:YL2_SNP_HDR_W];
        if (bk_gntd_valid[b]) begin
          gntd_q <= {
            bk_gntd_hdr[b*YL2_GNT_HDR_W+:YL2_GNT_HDR_W],
            bk_gntd_data[b*YL2_DATA_W+:YL2_DATA_W],
            bk_gntd_poison[b],
            bk_gntd_last[b]
          };
        end
        if (bk_gntn_valid[b]) gntn_hdr_q <= bk_gntn_hdr[b*YL2_GNT_HDR_W+:YL2_GNT_HDR_W];
      end

      assign dst_snp_hdr[b*YL2_SNP_HDR_W+:YL2_SNP_HDR_W] = snp_hdr_q;
      assign {dst_gntd_hdr[b*YL2_GNT_HDR_W+:YL2_GNT_HDR_W],
              dst_gntd_data[b*YL2_DATA_W+:YL2_DATA_W],
              dst_gntd_poison[b],
              dst_gntd_last[b]} = gntd_q;
      assign dst_gntn_hdr[b*YL2_GNT_HDR_W+:YL2_GNT_HDR_W] = gntn_hdr_q;

      assign xb_snp_credit[b*YL2_CORES+:YL2_CORES] = snp_credit_q;
      assign xb_gntd_credit[b*YL2_SRCS+:YL2_SRCS] = gntd_credit_q;
      assign xb_gntn_credit[b*YL2_SRCS+:YL2_SRCS] = gntn_credit_q;

      for (s = 0; s < YL2_SRCS; s = s + 1) begin : gen_src_out
        assign dst_gntd_valid[s*YL2_BANKS+b] = gntd_valid_q[s];
        assign dst_gntn_valid[s*YL2_BANKS+b] = gntn_valid_q[s];
        assign src_req_credit[s*YL2_BANKS+b] = req_credit_q[s];
      end

      for (s = 0; s < YL2_CORES; s = s + 1) begin : gen_core_out
        assign dst_snp_valid[s*YL2_BANKS+b] = snp_valid_q[s];
        assign src_evict_credit[s*YL2_BANKS+b] = evict_credit_q[s];
      end
    end
  endgenerate

endmodule
