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
    accept,
    accept_index,
    accept_illegal,
    release_valid,
    release_index,
    txn_valid,
    txn_older,
    txn_id,
    txn_addr,
    txn_len,
    txn_size,
    txn_burst,
    txn_illegal
);

  `include "yl2_defs.vh"
  `include "yl2_iop_func.vh"

  localparam ID_W = 4;
  localparam LEN_W = 8;
  localparam TXNS = YL2_IOP_TXNS;
  localparam TXN_W = YL2_IOP_TXN_W;
  localparam [TXNS-1:0] TXN_ONE = 1;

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

  // entry taken at the handshake and given back by the user
  output accept;
  output [TXN_W-1:0] accept_index;
  output accept_illegal;
  input release_valid;
  input [TXN_W-1:0] release_index;

  // entries, flattened by index
  output reg [TXNS-1:0] txn_valid;
  output [TXNS*TXNS-1:0] txn_older;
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
  reg [TXNS-1:0] older_q[0:TXNS-1];

  // lowest free entry
  wire [TXNS-1:0] free = ~txn_valid;
  wire [TXNS-1:0] accept_onehot = free & (~free + TXN_ONE);
  wire [TXNS-1:0] release_onehot = release_valid ? (TXN_ONE << release_index) : {TXNS{1'b0}};

  assign full = &txn_valid;
  assign accept = ax_valid && ax_ready;
  assign accept_index = iop_index(accept_onehot);

  yl2_iop_check u_check (
      .addr   (ax_addr[11:0]),
      .size   (ax_size),
      .burst  (ax_burst),
      .len    (ax_len),
      .illegal(accept_illegal)
  );

  always @(posedge clk) begin
    if (accept) begin
      id_q[accept_index]    <= ax_id;
      addr_q[accept_index]  <= ax_addr;
      len_q[accept_index]   <= ax_len;
      size_q[accept_index]  <= ax_size;
      burst_q[accept_index] <= ax_burst;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txn_valid   <= {TXNS{1'b0}};
      txn_illegal <= {TXNS{1'b0}};
    end else begin
      txn_valid <= (txn_valid & ~release_onehot) | (accept ? accept_onehot : {TXNS{1'b0}});
      if (accept) txn_illegal[accept_index] <= accept_illegal;
    end
  end

  // age matrix, a new entry is younger than every entry still in use
  genvar t;
  generate
    for (t = 0; t < TXNS; t = t + 1) begin : gen_age
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          older_q[t] <= {TXNS{1'b0}};
        end else if (accept && accept_onehot[t]) begin
          older_q[t] <= txn_valid & ~release_onehot;
        end else if (accept) begin
          older_q[t] <= older_q[t] & ~accept_onehot;
        end
      end

      assign txn_older[t*TXNS+:TXNS] = older_q[t];
      assign txn_id[t*ID_W+:ID_W] = id_q[t];
      assign txn_addr[t*YL2_ADDR_W+:YL2_ADDR_W] = addr_q[t];
      assign txn_len[t*LEN_W+:LEN_W] = len_q[t];
      assign txn_size[t*3+:3] = size_q[t];
      assign txn_burst[t*2+:2] = burst_q[t];
    end
  endgenerate

endmodule
