module yl2_iop (
    clk,
    rst_n,
    init_done,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    io_req_valid,
    xb_req_ready,
    io_req_bank,
    io_req_hdr,
    io_req_data,
    io_req_mask,
    io_req_poison,
    io_req_last,
    xb_req_credit,
    xb_gntd_valid,
    xb_gntd_hdr,
    xb_gntd_data,
    xb_gntd_poison,
    xb_gntd_last,
    xb_gntn_valid,
    xb_gntn_hdr,
    io_gntd_credit,
    io_gntn_credit
);

  `include "yl2_defs.vh"

  localparam ID_W = 4;
  localparam LEN_W = 8;
  localparam SLOT_W = 4;
  localparam TXN_W = 3;

  input clk;
  input rst_n;
  input init_done;

  // AXI4 slave
  input [ID_W-1:0] s_axi_awid;
  input [YL2_ADDR_W-1:0] s_axi_awaddr;
  input [LEN_W-1:0] s_axi_awlen;
  input [2:0] s_axi_awsize;
  input [1:0] s_axi_awburst;
  input s_axi_awvalid;
  output s_axi_awready;
  input [YL2_DATA_W-1:0] s_axi_wdata;
  input [YL2_STRB_W-1:0] s_axi_wstrb;
  input s_axi_wlast;
  input s_axi_wvalid;
  output s_axi_wready;
  output [ID_W-1:0] s_axi_bid;
  output [1:0] s_axi_bresp;
  output s_axi_bvalid;
  input s_axi_bready;
  input [ID_W-1:0] s_axi_arid;
  input [YL2_ADDR_W-1:0] s_axi_araddr;
  input [LEN_W-1:0] s_axi_arlen;
  input [2:0] s_axi_arsize;
  input [1:0] s_axi_arburst;
  input s_axi_arvalid;
  output s_axi_arready;
  output [ID_W-1:0] s_axi_rid;
  output [YL2_DATA_W-1:0] s_axi_rdata;
  output [1:0] s_axi_rresp;
  output s_axi_rlast;
  output s_axi_rvalid;
  input s_axi_rready;

  // crossbar source and destination 8
  output io_req_valid;
  input xb_req_ready;
  output [YL2_BANK_W-1:0] io_req_bank;
  output [YL2_REQ_HDR_W-1:0] io_req_hdr;
  output [YL2_DATA_W-1:0] io_req_data;
  output [YL2_STRB_W-1:0] io_req_mask;
  output io_req_poison;
  output io_req_last;
  input [YL2_BANKS-1:0] xb_req_credit;
  input [YL2_BANKS-1:0] xb_gntd_valid;
  input [YL2_BANKS*YL2_GNT_HDR_W-1:0] xb_gntd_hdr;
  input [YL2_BANKS*YL2_DATA_W-1:0] xb_gntd_data;
  input [YL2_BANKS-1:0] xb_gntd_poison;
  input [YL2_BANKS-1:0] xb_gntd_last;
  input [YL2_BANKS-1:0] xb_gntn_valid;
  input [YL2_BANKS*YL2_GNT_HDR_W-1:0] xb_gntn_hdr;
  output [YL2_BANKS-1:0] io_gntd_credit;
  output [YL2_BANKS-1:0] io_gntn_credit;

  wire rq_valid;
  wire rq_ready;
  wire [YL2_LINE_W-1:0] rq_line;
  wire [SLOT_W-1:0] rq_slot;
  wire wq_valid;
  wire wq_ready;
  wire [YL2_LINE_W-1:0] wq_line;
  wire [YL2_LINE_DATA_W-1:0] wq_data;
  wire [YL2_LINE_STRB_W-1:0] wq_mask;
  wire [TXN_W-1:0] wq_txn;
  wire fill_valid;
  wire [SLOT_W-1:0] fill_slot;
  wire fill_beat;
  wire [YL2_DATA_W-1:0] fill_data;
  wire fill_poison;
  wire fill_error;
  wire fail_valid;
  wire [SLOT_W-1:0] fail_slot;
  wire done_valid;
  wire [TXN_W-1:0] done_txn;
  wire done_error;
  wire gd_valid;
  wire [YL2_LINE_W-1:0] gd_line;
  wire [YL2_DATA_W-1:0] gd_data;
  wire gd_poison;
  wire gd_error;
  wire gd_beat;
  wire gd_last;
  wire gn_valid;
  wire [YL2_LINE_W-1:0] gn_line;
  wire gn_error;

  // reads
  yl2_iop_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .rq_valid     (rq_valid),
      .rq_ready     (rq_ready),
      .rq_line      (rq_line),
      .rq_slot      (rq_slot),
      .fill_valid   (fill_valid),
      .fill_slot    (fill_slot),
      .fill_beat    (fill_beat),
      .fill_data    (fill_data),
      .fill_poison  (fill_poison),
      .fill_error   (fill_error),
      .fail_valid   (fail_valid),
      .fail_slot    (fail_slot)
  );

  // writes
  yl2_iop_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .wq_valid     (wq_valid),
      .wq_ready     (wq_ready),
      .wq_line      (wq_line),
      .wq_data      (wq_data),
      .wq_mask      (wq_mask),
      .wq_txn       (wq_txn),
      .done_valid   (done_valid),
      .done_txn     (done_txn),
      .done_error   (done_error)
  );

  // line requests onto the request lane
  yl2_iop_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .rq_valid     (rq_valid),
      .rq_ready     (rq_ready),
      .rq_line      (rq_line),
      .rq_slot      (rq_slot),
      .wq_valid     (wq_valid),
      .wq_ready     (wq_ready),
      .wq_line      (wq_line),
      .wq_data      (wq_data),
      .wq_mask      (wq_mask),
      .wq_txn       (wq_txn),
      .io_req_valid (io_req_valid),
      .xb_req_ready (xb_req_ready),
      .io_req_bank  (io_req_bank),
      .io_req_hdr   (io_req_hdr),
      .io_req_data  (io_req_data),
      .io_req_mask  (io_req_mask),
      .io_req_poison(io_req_poison),
      .io_req_last  (io_req_last),
      .xb_req_credit(xb_req_credit),
      .gd_valid     (gd_valid),
      .gd_line      (gd_line),
      .gd_data      (gd_data),
      .gd_poison    (gd_poison),
      .gd_error     (gd_error),
      .gd_beat      (gd_beat),
      .gd_last      (gd_last),
      .gn_valid     (gn_valid),
      .gn_line      (gn_line),
      .gn_error     (gn_error),
      .fill_valid   (fill_valid),
      .fill_slot    (fill_slot),
      .fill_beat    (fill_beat),
      .fill_data    (fill_data),
      .fill_poison  (fill_poison),
      .fill_error   (fill_error),
      .fail_valid   (fail_valid),
      .fail_slot    (fail_slot),
      .done_valid   (done_valid),
      .done_txn     (done_txn),
      .done_error   (done_error)
  );

  // grant buffers and merge
  yl2_iop_gnt u_gnt (
      .clk           (clk),
      .rst_n         (rst_n),
      .xb_gntd_valid (xb_gntd_valid),
      .xb_gntd_hdr   (xb_gntd_hdr),
      .xb_gntd_data  (xb_gntd_data),
      .xb_gntd_poison(xb_gntd_poison),
      .xb_gntd_last  (xb_gntd_last),
      .xb_gntn_valid (xb_gntn_valid),
      .xb_gntn_hdr   (xb_gntn_hdr),
      .io_gntd_credit(io_gntd_credit),
      .io_gntn_credit(io_gntn_credit),
      .gd_valid      (gd_valid),
      .gd_line       (gd_line),
      .gd_data       (gd_data),
      .gd_poison     (gd_poison),
      .gd_error      (gd_error),
      .gd_beat       (gd_beat),
      .gd_last       (gd_last),
      .gn_valid      (gn_valid),
      .gn_line       (gn_line),
      .gn_error      (gn_error)
  );

endmodule
