module yl2_iop_table (
    clk,
    rst_n,
    ax_id,
    ax_addr,
    ax_len,
    ax_size,
    ax_burst,
    ax_valid,
    ax_ready,
    full,
    head,
    tail,
    accept,
    accept_illegal,
    txn_id,
    txn_addr,
    txn_len,
    txn_size,
    txn_burst,
    txn_illegal
);

  `include "yl2_defs.vh"

  localparam ID_W = 4;
  localparam LEN_W = 8;
  localparam TXNS = 8;
  localparam TXN_W = 3;
  localparam [TXN_W:0] TXN_ONE = 1;

  input clk;
  input rst_n;

  // address channel
  input [ID_W-1:0] ax_id;
  input [YL2_ADDR_W-1:0] ax_addr;
  input [LEN_W-1:0] ax_len;
  input [2:0] ax_size;
  input [1:0] ax_burst;
  input ax_valid;
  input ax_ready;
  output full;

  // ring pointers, the head kept by the user
  input [TXN_W:0] head;
  output reg [TXN_W:0] tail;
  output accept;
  output accept_illegal;

  // entries, flattened by index
  output [TXNS*ID_W-1:0] txn_id;
  output [TXNS*YL2_ADDR_W-1:0] txn_addr;
  output [TXNS*LEN_W-1:0] txn_len;
  output [TXNS*3-1:0] txn_size;
  output [TXNS*2-1:0] txn_burst;
  output reg [TXNS-1:0] txn_illegal;

  reg [ID_W-1:0] id_q[0:TXNS-1];
  reg [YL2_ADDR_W-1:0] addr_q[0:TXNS-1];
  reg [LEN_W-1:0] len_q[0:TXNS-1];
  reg [2:0] size_q[0:TXNS-1];
  reg [1:0] burst_q[0:TXNS-1];

  wire [TXN_W-1:0] tail_index = tail[TXN_W-1:0];

  assign full   = (tail[TXN_W] != head[TXN_W]) && (tail_index == head[TXN_W-1:0]);
  assign accept = ax_valid && ax_ready;

  yl2_iop_check u_check (
      .addr   (ax_addr[11:0]),
      .size   (ax_size),
      .burst  (ax_burst),
      .len    (ax_len),
      .illegal(accept_illegal)
  );

  always @(posedge clk) begin
    if (accept) begin
      id_q[tail_index]    <= ax_id;
      addr_q[tail_index]  <= ax_addr;
      len_q[tail_index]   <= ax_len;
      size_q[tail_index]  <= ax_size;
      burst_q[tail_index] <= ax_burst;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail        <= {TXN_W + 1{1'b0}};
      txn_illegal <= {TXNS{1'b0}};
    end else if (accept) begin
      tail                    <= tail + TXN_ONE;
      txn_illegal[tail_index] <= accept_illegal;
    end
  end

  genvar t;
  generate
    for (t = 0; t < TXNS; t = t + 1) begin : gen_out
      assign txn_id[t*ID_W+:ID_W] = id_q[t];
      assign txn_addr[t*YL2_ADDR_W+:YL2_ADDR_W] = addr_q[t];
      assign txn_len[t*LEN_W+:LEN_W] = len_q[t];
      assign txn_size[t*3+:3] = size_q[t];
      assign txn_burst[t*2+:2] = burst_q[t];
    end
  endgenerate

endmodule
