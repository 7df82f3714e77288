module yl2_iop_wr (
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
    wq_valid,
    wq_ready,
    wq_line,
    wq_data,
    wq_mask,
    wq_txn,
    done_valid,
    done_txn,
    done_error
);

  `include "yl2_defs.vh"

  localparam ID_W = 4;
  localparam LEN_W = 8;
  localparam TXNS = 8;
  localparam TXN_W = 3;
  localparam COUNT_W = 7;
  localparam WQ_W = YL2_LINE_W + YL2_LINE_DATA_W + YL2_LINE_STRB_W + TXN_W;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [TXN_W:0] TXN_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [LEN_W-1:0] LEN_ONE = 1;

  input clk;
  input rst_n;
  input init_done;

  // AXI write channels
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
  output reg [ID_W-1:0] s_axi_bid;
  output reg [1:0] s_axi_bresp;
  output reg s_axi_bvalid;
  input s_axi_bready;

  // line requests to the issue stage
  output wq_valid;
  input wq_ready;
  output [YL2_LINE_W-1:0] wq_line;
  output [YL2_LINE_DATA_W-1:0] wq_data;
  output [YL2_LINE_STRB_W-1:0] wq_mask;
  output [TXN_W-1:0] wq_txn;

  // write grants from the issue stage
  input done_valid;
  input [TXN_W-1:0] done_txn;
  input done_error;

  // transaction table, entered at the tail, walked by W, answered by B at the head
  reg [TXN_W:0] tail_q;
  reg [TXN_W:0] walk_q;
  reg [TXN_W:0] head_q;
  reg [ID_W-1:0] txn_id_q[0:TXNS-1];
  reg [YL2_ADDR_W-1:0] txn_addr_q[0:TXNS-1];
  reg [LEN_W-1:0] txn_len_q[0:TXNS-1];
  reg [2:0] txn_size_q[0:TXNS-1];
  reg [1:0] txn_burst_q[0:TXNS-1];
  reg [TXNS-1:0] txn_illegal_q;
  reg [TXNS-1:0] txn_error_q;
  reg [COUNT_W-1:0] txn_pending_q[0:TXNS-1];

  wire table_full = (tail_q[TXN_W] != head_q[TXN_W]) && (tail_q[TXN_W-1:0] == head_q[TXN_W-1:0]);
  wire aw_transfer = s_axi_awvalid && s_axi_awready;
  wire aw_illegal;

  assign s_axi_awready = init_done && !table_full;

  yl2_iop_check u_aw_check (
      .addr   (s_axi_awaddr[11:0]),
      .size   (s_axi_awsize),
      .burst  (s_axi_awburst),
      .len    (s_axi_awlen),
      .illegal(aw_illegal)
  );

  always @(posedge clk) begin
    if (aw_transfer) begin
      txn_id_q[tail_q[TXN_W-1:0]]    <= s_axi_awid;
      txn_addr_q[tail_q[TXN_W-1:0]]  <= s_axi_awaddr;
      txn_len_q[tail_q[TXN_W-1:0]]   <= s_axi_awlen;
      txn_size_q[tail_q[TXN_W-1:0]]  <= s_axi_awsize;
      txn_burst_q[tail_q[TXN_W-1:0]] <= s_axi_awburst;
    end
  end

  // W walker, one beat a cycle
  wire [TXN_W-1:0] walk_index = walk_q[TXN_W-1:0];
  reg w_mid_q;
  reg [11:0] w_addr_q;
  reg [LEN_W-1:0] w_left_q;
  reg [YL2_LINE_DATA_W-1:0] stage_data_q;
  reg [YL2_LINE_STRB_W-1:0] stage_mask_q;
  wire w_has = walk_q != tail_q;
  wire [YL2_ADDR_W-1:0] w_base = txn_addr_q[walk_index];
  wire [11:0] w_addr = w_mid_q ? w_addr_q : w_base[11:0];
  wire [LEN_W-1:0] w_left = w_mid_q ? w_left_q : txn_len_q[walk_index];
  wire w_illegal = txn_illegal_q[walk_index];
  wire [11:0] w_next;
  wire [31:0] w_lanes;
  wire w_last = w_left == {LEN_W{1'b0}};
  wire w_end = w_last || (w_next[11:6] != w_addr[11:6]);
  wire w_push_needed = w_end && !w_illegal;
  wire wq_in_ready;

  assign s_axi_wready = w_has && (!w_push_needed || wq_in_ready);

  wire w_transfer = s_axi_wvalid && s_axi_wready;
  wire w_push = w_transfer && w_push_needed;

  yl2_iop_beat u_w_beat (
      .addr     (w_addr),
      .size     (txn_size_q[walk_index]),
      .burst    (txn_burst_q[walk_index]),
      .len      (txn_len_q[walk_index]),
      .next_addr(w_next),
      .lanes    (w_lanes)
  );

  // merge the beat into the line being gathered, later beats win
  wire [YL2_STRB_W-1:0] w_strobe = s_axi_wstrb & w_lanes;
  wire [YL2_LINE_STRB_W-1:0] beat_mask = w_addr[5] ? {w_strobe, {YL2_STRB_W{1'b0}}} :
      {{YL2_STRB_W{1'b0}}, w_strobe};
  wire [YL2_LINE_STRB_W-1:0] merged_mask = stage_mask_q | beat_mask;
  reg [YL2_LINE_DATA_W-1:0] merged_data;
  integer k;
  always @(*) begin
    for (k = 0; k < YL2_LINE_STRB_W; k = k + 1) begin
      merged_data[8*k+:8] = beat_mask[k] ? s_axi_wdata[8*(k%YL2_STRB_W)+:8] : stage_data_q[8*k+:8];
    end
  end

  always @(posedge clk) begin
    if (w_transfer && !w_push_needed) stage_data_q <= merged_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q       <= {TXN_W + 1{1'b0}};
      w_mid_q      <= 1'b0;
      w_addr_q     <= 12'd0;
      w_left_q     <= {LEN_W{1'b0}};
      stage_mask_q <= {YL2_LINE_STRB_W{1'b0}};
    end else if (w_transfer) begin
      if (w_last) begin
        walk_q  <= walk_q + TXN_ONE;
        w_mid_q <= 1'b0;
      end else begin
        w_mid_q  <= 1'b1;
        w_addr_q <= w_next;
        w_left_q <= w_left - LEN_ONE;
      end
      stage_mask_q <= w_end ? {YL2_LINE_STRB_W{1'b0}} : merged_mask;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  yl2_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(2)
  ) u_wq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push),
      .in_ready (wq_in_ready),
      .in_data  ({w_base[YL2_ADDR_W-1:12], w_addr[11:6], merged_data, merged_mask, walk_index}),
      .out_valid(wq_valid),
      .out_ready(wq_ready),
      .out_data ({wq_line, wq_data, wq_mask, wq_txn}),
      .count    (wq_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= {TXN_W + 1{1'b0}};
    end else if (aw_transfer) begin
      tail_q <= tail_q + TXN_ONE;
    end
  end

  // line requests not yet granted, per transaction
  genvar t;
  generate
    for (t = 0; t < TXNS; t = t + 1) begin : gen_txn
      localparam [TXN_W-1:0] TXN_ID = t;

      wire open_here = aw_transfer && (tail_q[TXN_W-1:0] == TXN_ID);
      wire push_here = w_push && (walk_index == TXN_ID);
      wire done_here = done_valid && (done_txn == TXN_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          txn_illegal_q[t] <= 1'b0;
          txn_error_q[t]   <= 1'b0;
          txn_pending_q[t] <= {COUNT_W{1'b0}};
        end else if (open_here) begin
          txn_illegal_q[t] <= aw_illegal;
          txn_error_q[t]   <= aw_illegal;
          txn_pending_q[t] <= {COUNT_W{1'b0}};
        end else begin
          if (push_here && !done_here) txn_pending_q[t] <= txn_pending_q[t] + COUNT_ONE;
          if (done_here && !push_here) txn_pending_q[t] <= txn_pending_q[t] - COUNT_ONE;
          if (done_here && done_error) txn_error_q[t] <= 1'b1;
        end
      end
    end
  endgenerate

  // write response once every line of the burst has been granted
  wire [TXN_W-1:0] head_index = head_q[TXN_W-1:0];
  wire b_ready_txn = (head_q != walk_q) && (txn_pending_q[head_index] == {COUNT_W{1'b0}});
  wire b_load = b_ready_txn && (!s_axi_bvalid || s_axi_bready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= {TXN_W + 1{1'b0}};
      s_axi_bvalid <= 1'b0;
      s_axi_bid    <= {ID_W{1'b0}};
      s_axi_bresp  <= RESP_OKAY;
    end else if (b_load) begin
      head_q       <= head_q + TXN_ONE;
      s_axi_bvalid <= 1'b1;
      s_axi_bid    <= txn_id_q[head_index];
      s_axi_bresp  <= txn_error_q[head_index] ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axi_bready) begin
      s_axi_bvalid <= 1'b0;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = s_axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
