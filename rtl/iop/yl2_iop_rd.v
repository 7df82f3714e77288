module yl2_iop_rd (
    clk,
    rst_n,
    init_done,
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
    rq_valid,
    rq_ready,
    rq_line,
    rq_slot,
    fill_valid,
    fill_slot,
    fill_beat,
    fill_data,
    fill_poison,
    fill_error,
    fail_valid,
    fail_slot
);

  `include "yl2_defs.vh"

  localparam ID_W = 4;
  localparam LEN_W = 8;
  localparam TXNS = 8;
  localparam TXN_W = 3;
  localparam SLOTS = 16;
  localparam SLOT_W = 4;
  localparam OUT_W = ID_W + YL2_DATA_W + 2 + 1;
  localparam [2:0] OUT_DEPTH = 3'd3;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [TXN_W:0] TXN_ONE = 1;
  localparam [SLOT_W:0] SLOT_ONE = 1;
  localparam [SLOT_W:0] SLOTS_ALL = SLOTS;
  localparam [LEN_W-1:0] LEN_ONE = 1;

  input clk;
  input rst_n;
  input init_done;

  // AXI read channels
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

  // line requests to the issue stage
  output rq_valid;
  input rq_ready;
  output [YL2_LINE_W-1:0] rq_line;
  output [SLOT_W-1:0] rq_slot;

  // grant beats from the issue stage
  input fill_valid;
  input [SLOT_W-1:0] fill_slot;
  input fill_beat;
  input [YL2_DATA_W-1:0] fill_data;
  input fill_poison;
  input fill_error;
  input fail_valid;
  input [SLOT_W-1:0] fail_slot;

  // transaction table, entered at the tail, split, then drained by R at the head
  wire [TXN_W:0] tail;
  reg [TXN_W:0] split_q;
  reg [TXN_W:0] head_q;
  wire [TXNS*ID_W-1:0] txn_id;
  wire [TXNS*YL2_ADDR_W-1:0] txn_addr;
  wire [TXNS*LEN_W-1:0] txn_len;
  wire [TXNS*3-1:0] txn_size;
  wire [TXNS*2-1:0] txn_burst;
  wire [TXNS-1:0] txn_illegal;

  /* verilator lint_off UNUSEDSIGNAL */
  wire ar_transfer;
  wire ar_illegal;
  /* verilator lint_on UNUSEDSIGNAL */

  yl2_iop_table u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .ax_id         (s_axi_arid),
      .ax_addr       (s_axi_araddr),
      .ax_len        (s_axi_arlen),
      .ax_size       (s_axi_arsize),
      .ax_burst      (s_axi_arburst),
      .ax_valid      (s_axi_arvalid),
      .ax_ready      (s_axi_arready),
      .head          (head_q),
      .tail          (tail),
      .accept        (ar_transfer),
      .accept_illegal(ar_illegal),
      .txn_id        (txn_id),
      .txn_addr      (txn_addr),
      .txn_len       (txn_len),
      .txn_size      (txn_size),
      .txn_burst     (txn_burst),
      .txn_illegal   (txn_illegal)
  );

  // reorder slots, one line each, allocated by the splitter and freed by R
  reg [SLOT_W:0] slot_tail_q;
  reg [SLOT_W:0] slot_head_q;
  reg [SLOTS-1:0] beat0_ready_q;
  reg [SLOTS-1:0] beat1_ready_q;
  reg [SLOTS-1:0] beat0_poison_q;
  reg [SLOTS-1:0] beat1_poison_q;
  reg [SLOTS-1:0] slot_error_q;
  wire slot_free = (slot_tail_q - slot_head_q) != SLOTS_ALL;

  // splitter, one beat a cycle
  wire [TXN_W-1:0] split_index = split_q[TXN_W-1:0];
  reg split_mid_q;
  reg [11:0] split_addr_q;
  reg [LEN_W-1:0] split_left_q;
  reg split_start_q;
  wire split_has = split_q != tail;
  wire [YL2_ADDR_W-1:0] split_base = txn_addr[split_index*YL2_ADDR_W+:YL2_ADDR_W];
  wire [LEN_W-1:0] split_len = txn_len[split_index*LEN_W+:LEN_W];
  wire [11:0] split_addr = split_mid_q ? split_addr_q : split_base[11:0];
  wire [LEN_W-1:0] split_left = split_mid_q ? split_left_q : split_len;
  wire split_start = split_mid_q ? split_start_q : 1'b1;
  wire split_illegal = txn_illegal[split_index];
  wire [11:0] split_next;
  wire [31:0] split_lanes;
  wire split_last = split_left == {LEN_W{1'b0}};
  wire split_end = split_last || (split_next[11:6] != split_addr[11:6]);
  wire split_alloc = split_start && !split_illegal;
  wire rq_in_ready;
  wire split_go = split_has && (split_illegal || !split_alloc || (slot_free && rq_in_ready));
  wire split_push = split_go && split_alloc;

  yl2_iop_beat u_split_beat (
      .addr     (split_addr),
      .size     (txn_size[split_index*3+:3]),
      .burst    (txn_burst[split_index*2+:2]),
      .len      (split_len),
      .next_addr(split_next),
      .lanes    (split_lanes)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q       <= {TXN_W + 1{1'b0}};
      split_mid_q   <= 1'b0;
      split_addr_q  <= 12'd0;
      split_left_q  <= {LEN_W{1'b0}};
      split_start_q <= 1'b0;
      slot_tail_q   <= {SLOT_W + 1{1'b0}};
    end else begin
      if (split_go) begin
        if (split_illegal || split_last) begin
          split_q     <= split_q + TXN_ONE;
          split_mid_q <= 1'b0;
        end else begin
          split_mid_q   <= 1'b1;
          split_addr_q  <= split_next;
          split_left_q  <= split_left - LEN_ONE;
          split_start_q <= split_end;
        end
      end
      if (split_push) slot_tail_q <= slot_tail_q + SLOT_ONE;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] rq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  yl2_fifo #(
      .WIDTH(YL2_LINE_W + SLOT_W),
      .DEPTH(2)
  ) u_rq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (split_push),
      .in_ready (rq_in_ready),
      .in_data  ({split_base[YL2_ADDR_W-1:12], split_addr[11:6], slot_tail_q[SLOT_W-1:0]}),
      .out_valid(rq_valid),
      .out_ready(rq_ready),
      .out_data ({rq_line, rq_slot}),
      .count    (rq_count)
  );

  // reorder storage, row {slot, beat}
  wire [YL2_DATA_W-1:0] rob_rdata;
  wire rob_read;
  wire [SLOT_W:0] rob_raddr;

  yl2_ram_1r1w #(
      .WIDTH(YL2_DATA_W),
      .DEPTH(2 * SLOTS)
  ) u_rob (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (rob_read),
      .raddr(rob_raddr),
      .rdata(rob_rdata),
      .wen  (fill_valid),
      .waddr({fill_slot, fill_beat}),
      .wdata(fill_data),
      .wmask({YL2_DATA_W{1'b1}})
  );

  // R walker, one beat a cycle in acceptance order
  wire [TXN_W-1:0] head_index = head_q[TXN_W-1:0];
  wire [SLOT_W-1:0] head_slot = slot_head_q[SLOT_W-1:0];
  reg r_mid_q;
  reg [11:0] r_addr_q;
  reg [LEN_W-1:0] r_left_q;
  reg pend_q;
  reg [ID_W-1:0] pend_id_q;
  reg pend_last_q;
  reg pend_error_q;
  reg pend_zero_q;
  reg [31:0] pend_lanes_q;
  wire [1:0] out_count;

  // R starts a transaction once the splitter has begun it, so its entry is never freed early
  wire r_has = (head_q != split_q) || (split_mid_q && (head_q != tail));
  wire [YL2_ADDR_W-1:0] r_base = txn_addr[head_index*YL2_ADDR_W+:YL2_ADDR_W];
  wire [LEN_W-1:0] r_len = txn_len[head_index*LEN_W+:LEN_W];
  wire [11:0] r_addr = r_mid_q ? r_addr_q : r_base[11:0];
  wire [LEN_W-1:0] r_left = r_mid_q ? r_left_q : r_len;
  wire r_illegal = txn_illegal[head_index];
  wire [11:0] r_next;
  wire [31:0] r_lanes;
  wire r_last = r_left == {LEN_W{1'b0}};
  wire r_end = r_last || (r_next[11:6] != r_addr[11:6]);
  // the last beat of a run waits for the whole grant, so no beat arrives in a freed slot
  wire r_both_ready = beat0_ready_q[head_slot] && beat1_ready_q[head_slot];
  wire r_beat_ready = r_end ? r_both_ready :
      r_addr[5] ? beat1_ready_q[head_slot] : beat0_ready_q[head_slot];
  wire r_beat_poison = r_addr[5] ? beat1_poison_q[head_slot] : beat0_poison_q[head_slot];
  wire r_space = ({1'b0, out_count} + {2'b00, pend_q}) < OUT_DEPTH;
  wire r_go = r_has && r_space && (r_illegal || r_beat_ready);
  wire r_release = r_go && !r_illegal && r_end;

  assign rob_read  = r_go && !r_illegal;
  assign rob_raddr = {head_slot, r_addr[5]};

  yl2_iop_beat u_r_beat (
      .addr     (r_addr),
      .size     (txn_size[head_index*3+:3]),
      .burst    (txn_burst[head_index*2+:2]),
      .len      (r_len),
      .next_addr(r_next),
      .lanes    (r_lanes)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= {TXN_W + 1{1'b0}};
      r_mid_q      <= 1'b0;
      r_addr_q     <= 12'd0;
      r_left_q     <= {LEN_W{1'b0}};
      slot_head_q  <= {SLOT_W + 1{1'b0}};
      pend_q       <= 1'b0;
      pend_id_q    <= {ID_W{1'b0}};
      pend_last_q  <= 1'b0;
      pend_error_q <= 1'b0;
      pend_zero_q  <= 1'b0;
      pend_lanes_q <= 32'd0;
    end else begin
      pend_q <= r_go;
      if (r_go) begin
        if (r_last) begin
          head_q  <= head_q + TXN_ONE;
          r_mid_q <= 1'b0;
        end else begin
          r_mid_q  <= 1'b1;
          r_addr_q <= r_next;
          r_left_q <= r_left - LEN_ONE;
        end
        pend_id_q    <= txn_id[head_index*ID_W+:ID_W];
        pend_last_q  <= r_last;
        pend_error_q <= r_illegal || r_beat_poison || slot_error_q[head_slot];
        pend_zero_q  <= r_illegal || slot_error_q[head_slot];
        pend_lanes_q <= r_lanes;
      end
      if (r_release) slot_head_q <= slot_head_q + SLOT_ONE;
    end
  end

  // slot flags
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : gen_slot
      localparam [SLOT_W-1:0] SLOT_ID = s;

      wire release_here = r_release && (head_slot == SLOT_ID);
      wire fill_here = fill_valid && (fill_slot == SLOT_ID);
      wire fail_here = fail_valid && (fail_slot == SLOT_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          beat0_ready_q[s]  <= 1'b0;
          beat1_ready_q[s]  <= 1'b0;
          beat0_poison_q[s] <= 1'b0;
          beat1_poison_q[s] <= 1'b0;
          slot_error_q[s]   <= 1'b0;
        end else if (release_here) begin
          beat0_ready_q[s] <= 1'b0;
          beat1_ready_q[s] <= 1'b0;
          slot_error_q[s]  <= 1'b0;
        end else begin
          if (fill_here && !fill_beat) begin
            beat0_ready_q[s]  <= 1'b1;
            beat0_poison_q[s] <= fill_poison;
          end
          if (fill_here && fill_beat) begin
            beat1_ready_q[s]  <= 1'b1;
            beat1_poison_q[s] <= fill_poison;
          end
          if (fail_here) begin
            beat0_ready_q[s] <= 1'b1;
            beat1_ready_q[s] <= 1'b1;
          end
          if ((fill_here && fill_error) || fail_here) slot_error_q[s] <= 1'b1;
        end
      end
    end
  endgenerate

  // R output, three places so that reads issued before a stall still fit and a
  // beat can be read every cycle while one waits on the channel
  reg [YL2_DATA_W-1:0] pend_data;
  integer k;
  always @(*) begin
    for (k = 0; k < YL2_STRB_W; k = k + 1) begin
      pend_data[8*k+:8] = (pend_lanes_q[k] && !pend_zero_q) ? rob_rdata[8*k+:8] : 8'd0;
    end
  end

  wire out_in_ready;
  wire [1:0] out_resp = pend_error_q ? RESP_SLVERR : RESP_OKAY;

  yl2_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(3)
  ) u_r_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pend_q),
      .in_ready (out_in_ready),
      .in_data  ({pend_id_q, pend_data, out_resp, pend_last_q}),
      .out_valid(s_axi_rvalid),
      .out_ready(s_axi_rready),
      .out_data ({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}),
      .count    (out_count)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = out_in_ready | (|split_lanes) | (|r_base[YL2_ADDR_W-1:12]);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
