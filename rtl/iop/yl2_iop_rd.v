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
  `include "yl2_iop_func.vh"

  localparam ID_W = 4;
  localparam LEN_W = 8;
  localparam TXNS = YL2_IOP_TXNS;
  localparam TXN_W = YL2_IOP_TXN_W;
  localparam SLOTS = 16;
  localparam SLOT_W = 4;
  localparam OUT_W = TXN_W + ID_W + YL2_DATA_W + 2 + 1;
  localparam [2:0] OUT_DEPTH = 3'd3;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [TXNS-1:0] TXN_ONE = 1;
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

  // transaction table, split in AR order and freed when rlast is taken
  wire [TXNS-1:0] txn_valid;
  wire [TXNS*TXNS-1:0] txn_older;
  wire [TXNS*ID_W-1:0] txn_id;
  wire [TXNS*YL2_ADDR_W-1:0] txn_addr;
  wire [TXNS*LEN_W-1:0] txn_len;
  wire [TXNS*3-1:0] txn_size;
  wire [TXNS*2-1:0] txn_burst;
  wire [TXNS-1:0] txn_illegal;
  wire ar_transfer;
  wire [TXN_W-1:0] ar_index;
  wire r_done;
  wire [TXN_W-1:0] out_txn;

  /* verilator lint_off UNUSEDSIGNAL */
  wire ar_illegal;
  /* verilator lint_on UNUSEDSIGNAL */
  wire table_full;

  assign s_axi_arready = init_done && !table_full;

  yl2_iop_table u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .ax_id         (s_axi_arid),
      .ax_addr       (s_axi_araddr),
      .ax_len        (s_axi_arlen),
      .ax_size       (s_axi_arsize),
      .ax_burst      (s_axi_arburst),
      .ax_valid      (s_axi_arvalid),
      .ax_ready      (s_axi_arready),
      .full          (table_full),
      .accept        (ar_transfer),
      .accept_index  (ar_index),
      .accept_illegal(ar_illegal),
      .release_valid (r_done),
      .release_index (out_txn),
      .txn_valid     (txn_valid),
      .txn_older     (txn_older),
      .txn_id        (txn_id),
      .txn_addr      (txn_addr),
      .txn_len       (txn_len),
      .txn_size      (txn_size),
      .txn_burst     (txn_burst),
      .txn_illegal   (txn_illegal)
  );

  // reorder slots, one line each, taken lowest first by the splitter and freed by R
  reg [SLOTS-1:0] slot_used_q;
  reg [SLOTS-1:0] beat0_ready_q;
  reg [SLOTS-1:0] beat1_ready_q;
  reg [SLOTS-1:0] beat0_poison_q;
  reg [SLOTS-1:0] beat1_poison_q;
  reg [SLOTS-1:0] slot_error_q;
  reg [SLOTS-1:0] slot_linked_q;
  reg [SLOT_W-1:0] slot_next_q[0:SLOTS-1];
  reg [SLOT_W-1:0] first_slot_q[0:TXNS-1];
  wire slot_free = !(&slot_used_q);
  reg [SLOT_W-1:0] slot_pick;

  integer f;
  always @(*) begin
    slot_pick = {SLOT_W{1'b0}};
    for (f = SLOTS - 1; f >= 0; f = f - 1) begin
      if (!slot_used_q[f]) slot_pick = f[SLOT_W-1:0];
    end
  end

  // splitter, one beat a cycle, on the oldest transaction not yet split
  reg split_valid_q;
  reg [TXN_W-1:0] split_index_q;
  reg [TXNS-1:0] txn_unsplit_q;
  reg split_mid_q;
  reg [11:0] split_addr_q;
  reg [LEN_W-1:0] split_left_q;
  reg split_start_q;
  reg [SLOT_W-1:0] split_slot_q;
  wire split_has = split_valid_q;
  wire [YL2_ADDR_W-1:0] split_base = txn_addr[split_index_q*YL2_ADDR_W+:YL2_ADDR_W];
  wire [LEN_W-1:0] split_len = txn_len[split_index_q*LEN_W+:LEN_W];
  wire [11:0] split_addr = split_mid_q ? split_addr_q : split_base[11:0];
  wire [LEN_W-1:0] split_left = split_mid_q ? split_left_q : split_len;
  wire split_start = split_mid_q ? split_start_q : 1'b1;
  wire split_illegal = txn_illegal[split_index_q];
  wire [11:0] split_next;
  wire [31:0] split_lanes;
  wire split_last = split_left == {LEN_W{1'b0}};
  wire split_end = split_last || (split_next[11:6] != split_addr[11:6]);
  wire split_alloc = split_start && !split_illegal;
  wire rq_in_ready;
  wire split_go = split_has && (split_illegal || !split_alloc || (slot_free && rq_in_ready));
  wire split_push = split_go && split_alloc;
  wire split_finish = split_go && (split_illegal || split_last);
  wire [TXNS-1:0] split_onehot = split_valid_q ? (TXN_ONE << split_index_q) : {TXNS{1'b0}};
  wire [TXNS-1:0] split_oldest = iop_oldest(txn_unsplit_q & ~split_onehot, txn_older);
  wire [TXNS-1:0] ar_onehot = ar_transfer ? (TXN_ONE << ar_index) : {TXNS{1'b0}};

  // a new transaction is younger than every one waiting, so it is taken only when none waits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
      split_index_q <= {TXN_W{1'b0}};
    end else if (!split_valid_q || split_finish) begin
      split_valid_q <= (|split_oldest) || ar_transfer;
      split_index_q <= (|split_oldest) ? iop_index(split_oldest) : ar_index;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txn_unsplit_q <= {TXNS{1'b0}};
    end else begin
      txn_unsplit_q <= (txn_unsplit_q & ~(split_finish ? split_onehot : {TXNS{1'b0}})) | ar_onehot;
    end
  end

  yl2_iop_beat u_split_beat (
      .addr     (split_addr),
      .size     (txn_size[split_index_q*3+:3]),
      .burst    (txn_burst[split_index_q*2+:2]),
      .len      (split_len),
      .next_addr(split_next),
      .lanes    (split_lanes)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_mid_q   <= 1'b0;
      split_addr_q  <= 12'd0;
      split_left_q  <= {LEN_W{1'b0}};
      split_start_q <= 1'b0;
      split_slot_q  <= {SLOT_W{1'b0}};
    end else if (split_go) begin
      if (split_illegal || split_last) begin
        split_mid_q <= 1'b0;
      end else begin
        split_mid_q   <= 1'b1;
        split_addr_q  <= split_next;
        split_left_q  <= split_left - LEN_ONE;
        split_start_q <= split_end;
      end
      if (split_push) split_slot_q <= slot_pick;
    end
  end

  // each run points to the slot of the next run of its transaction
  always @(posedge clk) begin
    if (split_push && !split_mid_q) first_slot_q[split_index_q] <= slot_pick;
    if (split_push && split_mid_q) slot_next_q[split_slot_q] <= slot_pick;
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
      .in_data  ({split_base[YL2_ADDR_W-1:12], split_addr[11:6], slot_pick}),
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

  // R walker, one beat a cycle, one transaction at a time
  reg r_mid_q;
  reg [TXN_W-1:0] r_txn_q;
  reg [SLOT_W-1:0] r_slot_q;
  reg [11:0] r_addr_q;
  reg [LEN_W-1:0] r_left_q;
  reg next_valid_q;
  reg [TXN_W-1:0] next_txn_q;
  reg pend_q;
  reg [TXN_W-1:0] pend_txn_q;
  reg [ID_W-1:0] pend_id_q;
  reg pend_last_q;
  reg pend_error_q;
  reg pend_zero_q;
  reg [31:0] pend_lanes_q;
  wire [1:0] out_count;

  wire r_has = r_mid_q || next_valid_q;
  wire [TXN_W-1:0] r_index = r_mid_q ? r_txn_q : next_txn_q;
  wire [SLOT_W-1:0] r_slot = r_mid_q ? r_slot_q : first_slot_q[next_txn_q];
  wire [YL2_ADDR_W-1:0] r_base = txn_addr[r_index*YL2_ADDR_W+:YL2_ADDR_W];
  wire [LEN_W-1:0] r_len = txn_len[r_index*LEN_W+:LEN_W];
  wire [11:0] r_addr = r_mid_q ? r_addr_q : r_base[11:0];
  wire [LEN_W-1:0] r_left = r_mid_q ? r_left_q : r_len;
  wire r_illegal = txn_illegal[r_index];
  wire [11:0] r_next;
  wire [31:0] r_lanes;
  wire r_last = r_left == {LEN_W{1'b0}};
  wire r_end = r_last || (r_next[11:6] != r_addr[11:6]);

  // The last beat of a run waits for both beats of the grant, so that no beat lands in a freed
  // slot, and for the slot of the next run, so that the walker never loses its place.
  wire r_both_ready = beat0_ready_q[r_slot] && beat1_ready_q[r_slot];
  wire r_linked = r_last || slot_linked_q[r_slot];
  wire r_beat_ready = r_end ? r_both_ready && r_linked :
      r_addr[5] ? beat1_ready_q[r_slot] : beat0_ready_q[r_slot];
  wire r_beat_poison = r_addr[5] ? beat1_poison_q[r_slot] : beat0_poison_q[r_slot];
  wire r_space = ({1'b0, out_count} + {2'b00, pend_q}) < OUT_DEPTH;
  wire r_go = r_has && r_space && (r_illegal || r_beat_ready);
  wire r_start = r_go && !r_mid_q;
  wire r_release = r_go && !r_illegal && r_end;

  assign rob_read  = r_go && !r_illegal;
  assign rob_raddr = {r_slot, r_addr[5]};

  yl2_iop_beat u_r_beat (
      .addr     (r_addr),
      .size     (txn_size[r_index*3+:3]),
      .burst    (txn_burst[r_index*2+:2]),
      .len      (r_len),
      .next_addr(r_next),
      .lanes    (r_lanes)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_mid_q      <= 1'b0;
      r_txn_q      <= {TXN_W{1'b0}};
      r_slot_q     <= {SLOT_W{1'b0}};
      r_addr_q     <= 12'd0;
      r_left_q     <= {LEN_W{1'b0}};
      pend_q       <= 1'b0;
      pend_txn_q   <= {TXN_W{1'b0}};
      pend_id_q    <= {ID_W{1'b0}};
      pend_last_q  <= 1'b0;
      pend_error_q <= 1'b0;
      pend_zero_q  <= 1'b0;
      pend_lanes_q <= 32'd0;
    end else begin
      pend_q <= r_go;
      if (r_go) begin
        if (r_last) begin
          r_mid_q <= 1'b0;
        end else begin
          r_mid_q  <= 1'b1;
          r_txn_q  <= r_index;
          r_slot_q <= r_end ? slot_next_q[r_slot] : r_slot;
          r_addr_q <= r_next;
          r_left_q <= r_left - LEN_ONE;
        end
        pend_txn_q   <= r_index;
        pend_id_q    <= txn_id[r_index*ID_W+:ID_W];
        pend_last_q  <= r_last;
        pend_error_q <= r_illegal || r_beat_poison || slot_error_q[r_slot];
        pend_zero_q  <= r_illegal || slot_error_q[r_slot];
        pend_lanes_q <= r_lanes;
      end
    end
  end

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
      .in_data  ({pend_txn_q, pend_id_q, pend_data, out_resp, pend_last_q}),
      .out_valid(s_axi_rvalid),
      .out_ready(s_axi_rready),
      .out_data ({out_txn, s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}),
      .count    (out_count)
  );

  assign r_done = s_axi_rvalid && s_axi_rready && s_axi_rlast;

  // transaction state and the choice of the next transaction for R
  reg  [TXNS-1:0] txn_walked_q;
  wire [TXNS-1:0] txn_pending = txn_valid & ~txn_walked_q;
  wire [TXNS-1:0] txn_taken;
  wire [TXNS-1:0] txn_eligible;

  // The transaction on the walker is walked to its end before any other, so a later one,
  // even of its ID, may be chosen behind it. That removes the idle cycle between two reads.
  wire [TXNS-1:0] txn_waiting = txn_pending & ~txn_taken;

  genvar t;
  genvar u;
  generate
    for (t = 0; t < TXNS; t = t + 1) begin : gen_txn
      localparam [TXN_W-1:0] TXN_ID = t;

      wire [TXNS-1:0] older = txn_older[t*TXNS+:TXNS];
      wire split_done = txn_valid[t] && !txn_unsplit_q[t];
      wire splitting = split_valid_q && (split_index_q == TXN_ID) && split_mid_q;
      wire [SLOT_W-1:0] first_slot = first_slot_q[t];
      wire first_upper = txn_addr[t*YL2_ADDR_W+5];
      wire first_ready = txn_illegal[t] ||
          (first_upper ? beat1_ready_q[first_slot] : beat0_ready_q[first_slot]);
      wire [TXNS-1:0] same_id;

      for (u = 0; u < TXNS; u = u + 1) begin : gen_same_id
        assign same_id[u] = txn_id[u*ID_W+:ID_W] == txn_id[t*ID_W+:ID_W];
      end

      assign txn_taken[t] = (r_mid_q || r_start) && (r_index == TXN_ID);

      // A transaction still being split may only go first when nothing older waits, because
      // the slots for its later runs are freed by nothing else.
      assign txn_eligible[t] = txn_waiting[t] && first_ready &&
          !(|(txn_waiting & older & same_id)) &&
          (split_done || (splitting && !(|(txn_waiting & older))));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          txn_walked_q[t] <= 1'b0;
        end else if (ar_transfer && (ar_index == TXN_ID)) begin
          txn_walked_q[t] <= 1'b0;
        end else if (r_go && r_last && (r_index == TXN_ID)) begin
          txn_walked_q[t] <= 1'b1;
        end
      end
    end
  endgenerate

  // oldest eligible transaction, registered for the next cycle
  wire [TXNS-1:0] next_onehot = iop_oldest(txn_eligible, txn_older);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_txn_q   <= {TXN_W{1'b0}};
    end else begin
      next_valid_q <= |txn_eligible;
      next_txn_q   <= iop_index(next_onehot);
    end
  end

  // slot flags
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : gen_slot
      localparam [SLOT_W-1:0] SLOT_ID = s;

      wire alloc_here = split_push && (slot_pick == SLOT_ID);
      wire link_here = split_push && split_mid_q && (split_slot_q == SLOT_ID);
      wire release_here = r_release && (r_slot == SLOT_ID);
      wire fill_here = fill_valid && (fill_slot == SLOT_ID);
      wire fail_here = fail_valid && (fail_slot == SLOT_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_used_q[s]   <= 1'b0;
          slot_linked_q[s] <= 1'b0;
        end else if (alloc_here) begin
          slot_used_q[s]   <= 1'b1;
          slot_linked_q[s] <= 1'b0;
        end else begin
          if (release_here) slot_used_q[s] <= 1'b0;
          if (link_here) slot_linked_q[s] <= 1'b1;
        end
      end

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

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = out_in_ready | (|split_lanes) | (|r_base[YL2_ADDR_W-1:12]);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
