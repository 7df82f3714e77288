module yl2_iop_decerr (
    clk,
    rst_n,
    init_done,
    s_axi_awid,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_arlen,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready
);

  `include "yl2_defs.vh"

  localparam ID_W = 4;
  localparam LEN_W = 8;
  localparam [1:0] RESP_DECERR = 2'b11;
  localparam [LEN_W-1:0] LEN_ONE = 1;

  input clk;
  input rst_n;
  input init_done;
  input [ID_W-1:0] s_axi_awid;
  input s_axi_awvalid;
  output s_axi_awready;
  input s_axi_wlast;
  input s_axi_wvalid;
  output s_axi_wready;
  output [ID_W-1:0] s_axi_bid;
  output [1:0] s_axi_bresp;
  output s_axi_bvalid;
  input s_axi_bready;
  input [ID_W-1:0] s_axi_arid;
  input [LEN_W-1:0] s_axi_arlen;
  input s_axi_arvalid;
  output s_axi_arready;
  output [ID_W-1:0] s_axi_rid;
  output [YL2_DATA_W-1:0] s_axi_rdata;
  output [1:0] s_axi_rresp;
  output s_axi_rlast;
  output s_axi_rvalid;
  input s_axi_rready;

  reg write_busy_q;
  reg b_valid_q;
  reg [ID_W-1:0] b_id_q;
  reg read_busy_q;
  reg [ID_W-1:0] r_id_q;
  reg [LEN_W-1:0] r_left_q;

  // writes one at a time, W beats drained up to wlast
  assign s_axi_awready = init_done && !write_busy_q && !b_valid_q;
  assign s_axi_wready  = write_busy_q;
  assign s_axi_bvalid  = b_valid_q;
  assign s_axi_bid     = b_id_q;
  assign s_axi_bresp   = RESP_DECERR;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_busy_q <= 1'b0;
      b_valid_q    <= 1'b0;
      b_id_q       <= {ID_W{1'b0}};
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        write_busy_q <= 1'b1;
        b_id_q       <= s_axi_awid;
      end
      if (s_axi_wvalid && s_axi_wready && s_axi_wlast) begin
        write_busy_q <= 1'b0;
        b_valid_q    <= 1'b1;
      end
      if (s_axi_bvalid && s_axi_bready) b_valid_q <= 1'b0;
    end
  end

  // reads one at a time, len + 1 beats of zero
  assign s_axi_arready = init_done && !read_busy_q;
  assign s_axi_rvalid  = read_busy_q;
  assign s_axi_rid     = r_id_q;
  assign s_axi_rdata   = {YL2_DATA_W{1'b0}};
  assign s_axi_rresp   = RESP_DECERR;
  assign s_axi_rlast   = (r_left_q == {LEN_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q <= 1'b0;
      r_id_q      <= {ID_W{1'b0}};
      r_left_q    <= {LEN_W{1'b0}};
    end else if (s_axi_arvalid && s_axi_arready) begin
      read_busy_q <= 1'b1;
      r_id_q      <= s_axi_arid;
      r_left_q    <= s_axi_arlen;
    end else if (s_axi_rvalid && s_axi_rready) begin
      if (s_axi_rlast) read_busy_q <= 1'b0;
      r_left_q <= r_left_q - LEN_ONE;
    end
  end

endmodule
