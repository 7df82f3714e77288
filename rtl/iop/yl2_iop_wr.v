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
  `include "yl2_iop_func.vh"

  localparam ID_W = 4;
  localparam LEN_W = 8;
  localparam TXNS = YL2_IOP_TXNS;
  localparam TXN_W = YL2_IOP_TXN_W;
  localparam COUNT_W = 7;
  localparam WQ_W = YL2_LINE_W + YL2_LINE_DATA_W + YL2_LINE_STRB_W + TXN_W;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [TXNS-1:0] TXN_ONE = 1;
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

  // transaction table, walked by W in AW order and freed when B is taken
  wire [TXNS-1:0] txn_valid;
  wire [TXNS*TXNS-1:0] txn_older;
  wire [TXNS*ID_W-1:0] txn_id;
  wire [TXNS*YL2_ADDR_W-1:0] txn_addr;
  wire [TXNS*LEN_W-1:0] txn_len;
  wire [TXNS*3-1:0] txn_size;
  wire [TXNS*2-1:0] txn_burst;
  wire [TXNS-1:0] txn_illegal;
  reg [TXNS-1:0] txn_error_q;
  reg [COUNT_W-1:0] txn_pending_q[0:TXNS-1];
  wire aw_transfer;
  wire [TXN_W-1:0] aw_index;
  wire aw_illegal;
  wire table_full;
  wire b_transfer = s_axi_bvalid && s_axi_bready;
  reg [TXN_W-1:0] b_txn_q;

  assign s_axi_awready = init_done && !table_full;

  yl2_iop_table u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .ax_id         (s_axi_awid),
      .ax_addr       (s_axi_awaddr),
      .ax_len        (s_axi_awlen),
      .ax_size       (s_axi_awsize),
      .ax_burst      (s_axi_awburst),
      .ax_valid      (s_axi_awvalid),
      .ax_ready      (s_axi_awready),
      .full          (table_full),
      .accept        (aw_transfer),
      .accept_index  (aw_index),
      .accept_illegal(aw_illegal),
      .release_valid (b_transfer),
      .release_index (b_txn_q),
      .txn_valid     (txn_valid),
      .txn_older     (txn_older),
      .txn_id        (txn_id),
      .txn_addr      (txn_addr),
      .txn_len       (txn_len),
      .txn_size      (txn_size),
      .txn_burst     (txn_burst),
      .txn_illegal   (txn_illegal)
  );

  // W walker, one beat a cycle, on the oldest transaction not yet walked
  reg walk_valid_q;
  reg [TXN_W-1:0] walk_index_q;
  reg [TXNS-1:0] txn_walked_q;
  reg w_mid_q;
  reg [11:0] w_addr_q;
  reg [LEN_W-1:0] w_left_q;
  reg [YL2_LINE_DATA_W-1:0] stage_data_q;
  reg [YL2_LINE_STRB_W-1:0] stage_mask_q;
  wire w_has = walk_valid_q;
  wire [YL2_ADDR_W-1:0] w_base = txn_addr[walk_index_q*YL2_ADDR_W+:YL2_ADDR_W];
  wire [LEN_W-1:0] w_len = txn_len[walk_index_q*LEN_W+:LEN_W];
  wire [11:0] w_addr = w_mid_q ? w_addr_q : w_base[11:0];
  wire [LEN_W-1:0] w_left = w_mid_q ? w_left_q : w_len;
  wire w_illegal = txn_illegal[walk_index_q];
  wire [11:0] w_next;
  wire [31:0] w_lanes;
  wire w_last = w_left == {LEN_W{1'b0}};
  wire w_end = w_last || (w_next[11:6] != w_addr[11:6]);
  wire w_run_end = w_end && !w_illegal;
  wire w_push_needed;
  wire wq_in_ready;

  // the last beat of a run waits for queue room even when it turns out empty, so wready
  // never depends on wstrb
  assign s_axi_wready = w_has && (!w_run_end || wq_in_ready);

  wire w_transfer = s_axi_wvalid && s_axi_wready;
  wire w_push = w_transfer && w_push_needed;
  wire w_finish = w_transfer && w_last;
  wire [TXNS-1:0] walk_onehot = walk_valid_q ? (TXN_ONE << walk_index_q) : {TXNS{1'b0}};
  wire [TXNS-1:0] walk_oldest = iop_oldest(txn_valid & ~txn_walked_q & ~walk_onehot, txn_older);

  // a new transaction is younger than every one waiting, so it is taken only when none waits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
      walk_index_q <= {TXN_W{1'b0}};
    end else if (!walk_valid_q || w_finish) begin
      walk_valid_q <= (|walk_oldest) || aw_transfer;
      walk_index_q <= (|walk_oldest) ? iop_index(walk_oldest) : aw_index;
    end
  end

  yl2_iop_beat u_w_beat (
      .addr     (w_addr),
      .size     (txn_size[walk_index_q*3+:3]),
      .burst    (txn_burst[walk_index_q*2+:2]),
      .len      (w_len),
      .next_addr(w_next),
      .lanes    (w_lanes)
  );

  // merge the beat into the line being gathered, later beats win
  wire [YL2_STRB_W-1:0] w_strobe = s_axi_wstrb & w_lanes;
  wire [YL2_LINE_STRB_W-1:0] beat_mask = w_addr[5] ? {w_strobe, {YL2_STRB_W{1'b0}}} :
      {{YL2_STRB_W{1'b0}}, w_strobe};
  wire [YL2_LINE_STRB_W-1:0] merged_mask = stage_mask_q | beat_mask;

  // a run that writes no byte sends no line request
  assign w_push_needed = w_run_end && (|merged_mask);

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
      w_mid_q      <= 1'b0;
      w_addr_q     <= 12'd0;
      w_left_q     <= {LEN_W{1'b0}};
      stage_mask_q <= {YL2_LINE_STRB_W{1'b0}};
    end else if (w_transfer) begin
      if (w_last) begin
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
      .in_data  ({w_base[YL2_ADDR_W-1:12], w_addr[11:6], merged_data, merged_mask, walk_index_q}),
      .out_valid(wq_valid),
      .out_ready(wq_ready),
      .out_data ({wq_line, wq_data, wq_mask, wq_txn}),
      .count    (wq_count)
  );

  // lines not yet granted, walk and response state of each transaction
  reg [TXNS-1:0] txn_answered_q;
  wire [TXNS-1:0] txn_unanswered = txn_valid & ~txn_answered_q;
  wire [TXNS-1:0] txn_eligible;
  wire b_load = (|txn_eligible) && (!s_axi_bvalid || s_axi_bready);
  wire [TXNS-1:0] b_onehot = iop_oldest(txn_eligible, txn_older);
  wire [TXN_W-1:0] b_pick = iop_index(b_onehot);

  genvar t;
  genvar u;
  generate
    for (t = 0; t < TXNS; t = t + 1) begin : gen_txn
      localparam [TXN_W-1:0] TXN_ID = t;

      wire open_here = aw_transfer && (aw_index == TXN_ID);
      wire push_here = w_push && (walk_index_q == TXN_ID);
      wire done_here = done_valid && (done_txn == TXN_ID);
      wire walked_here = w_finish && (walk_index_q == TXN_ID);
      wire answer_here = b_load && b_onehot[t];
      wire [TXNS-1:0] same_id;

      for (u = 0; u < TXNS; u = u + 1) begin : gen_same_id
        assign same_id[u] = txn_id[u*ID_W+:ID_W] == txn_id[t*ID_W+:ID_W];
      end

      // an older open write of the same ID answers first
      assign txn_eligible[t] = txn_unanswered[t] && txn_walked_q[t] &&
          (txn_pending_q[t] == {COUNT_W{1'b0}}) &&
          !(|(txn_unanswered & txn_older[t*TXNS+:TXNS] & same_id));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          txn_error_q[t]    <= 1'b0;
          txn_pending_q[t]  <= {COUNT_W{1'b0}};
          txn_answered_q[t] <= 1'b0;
          txn_walked_q[t]   <= 1'b0;
        end else if (open_here) begin
          txn_error_q[t]    <= aw_illegal;
          txn_pending_q[t]  <= {COUNT_W{1'b0}};
          txn_answered_q[t] <= 1'b0;
          txn_walked_q[t]   <= 1'b0;
        end else begin
          if (push_here && !done_here) txn_pending_q[t] <= txn_pending_q[t] + COUNT_ONE;
          if (done_here && !push_here) txn_pending_q[t] <= txn_pending_q[t] - COUNT_ONE;
          if (done_here && done_error) txn_error_q[t] <= 1'b1;
          if (walked_here) txn_walked_q[t] <= 1'b1;
          if (answer_here) txn_answered_q[t] <= 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_bvalid <= 1'b0;
      s_axi_bid    <= {ID_W{1'b0}};
      s_axi_bresp  <= RESP_OKAY;
      b_txn_q      <= {TXN_W{1'b0}};
    end else if (b_load) begin
      s_axi_bvalid <= 1'b1;
      s_axi_bid    <= txn_id[b_pick*ID_W+:ID_W];
      b_txn_q      <= b_pick;
      s_axi_bresp  <= txn_error_q[b_pick] ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axi_bready) begin
      s_axi_bvalid <= 1'b0;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = s_axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
