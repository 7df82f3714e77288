module yl2_iop_issue (
    clk,
    rst_n,
    rq_valid,
    rq_ready,
    rq_line,
    rq_slot,
    wq_valid,
    wq_ready,
    wq_line,
    wq_data,
    wq_mask,
    wq_txn,
    io_req_valid,
    xb_req_ready,
    io_req_bank,
    io_req_hdr,
    io_req_data,
    io_req_mask,
    io_req_poison,
    io_req_last,
    xb_req_credit,
    gd_valid,
    gd_line,
    gd_data,
    gd_poison,
    gd_error,
    gd_beat,
    gd_last,
    gn_valid,
    gn_line,
    gn_error,
    fill_valid,
    fill_slot,
    fill_beat,
    fill_data,
    fill_poison,
    fill_error,
    fail_valid,
    fail_slot,
    done_valid,
    done_txn,
    done_error
);

  `include "yl2_defs.vh"

  localparam SLOTS = 16;
  localparam SLOT_W = 4;
  localparam WRITES = 16;
  localparam TXN_W = 3;
  localparam [WRITES-1:0] WRITE_ONE = 1;

  input clk;
  input rst_n;

  // line requests
  input rq_valid;
  output rq_ready;
  input [YL2_LINE_W-1:0] rq_line;
  input [SLOT_W-1:0] rq_slot;
  input wq_valid;
  output wq_ready;
  input [YL2_LINE_W-1:0] wq_line;
  input [YL2_LINE_DATA_W-1:0] wq_data;
  input [YL2_LINE_STRB_W-1:0] wq_mask;
  input [TXN_W-1:0] wq_txn;

  // request lane of source 8
  output io_req_valid;
  input xb_req_ready;
  output [YL2_BANK_W-1:0] io_req_bank;
  output [YL2_REQ_HDR_W-1:0] io_req_hdr;
  output [YL2_DATA_W-1:0] io_req_data;
  output [YL2_STRB_W-1:0] io_req_mask;
  output io_req_poison;
  output io_req_last;
  input [YL2_BANKS-1:0] xb_req_credit;

  // merged grants
  input gd_valid;
  input [YL2_LINE_W-1:0] gd_line;
  input [YL2_DATA_W-1:0] gd_data;
  input gd_poison;
  input gd_error;
  input gd_beat;
  input gd_last;
  input gn_valid;
  input [YL2_LINE_W-1:0] gn_line;
  input gn_error;

  // grant results
  output fill_valid;
  output [SLOT_W-1:0] fill_slot;
  output fill_beat;
  output [YL2_DATA_W-1:0] fill_data;
  output fill_poison;
  output fill_error;
  output fail_valid;
  output [SLOT_W-1:0] fail_slot;
  output done_valid;
  output [TXN_W-1:0] done_txn;
  output done_error;

  // lines in flight, reads by reorder slot and writes in their own entries
  reg [SLOTS-1:0] read_valid_q;
  reg [YL2_LINE_W-1:0] read_line_q[0:SLOTS-1];
  reg [WRITES-1:0] write_valid_q;
  reg [YL2_LINE_W-1:0] write_line_q[0:WRITES-1];
  reg [TXN_W-1:0] write_txn_q[0:WRITES-1];

  wire [SLOTS-1:0] rq_read_match;
  wire [SLOTS-1:0] wq_read_match;
  wire [SLOTS-1:0] gd_read_match;
  wire [SLOTS-1:0] gn_read_match;
  wire [WRITES-1:0] rq_write_match;
  wire [WRITES-1:0] wq_write_match;
  wire [WRITES-1:0] gn_write_match;

  genvar e;
  generate
    for (e = 0; e < SLOTS; e = e + 1) begin : gen_read_match
      assign rq_read_match[e] = read_valid_q[e] && (read_line_q[e] == rq_line);
      assign wq_read_match[e] = read_valid_q[e] && (read_line_q[e] == wq_line);
      assign gd_read_match[e] = read_valid_q[e] && (read_line_q[e] == gd_line);
      assign gn_read_match[e] = read_valid_q[e] && (read_line_q[e] == gn_line);
    end
    for (e = 0; e < WRITES; e = e + 1) begin : gen_write_match
      assign rq_write_match[e] = write_valid_q[e] && (write_line_q[e] == rq_line);
      assign wq_write_match[e] = write_valid_q[e] && (write_line_q[e] == wq_line);
      assign gn_write_match[e] = write_valid_q[e] && (write_line_q[e] == gn_line);
    end
  endgenerate

  // a request waits while an earlier one of its line is in flight
  wire [WRITES-1:0] write_free = ~write_valid_q;
  wire [WRITES-1:0] write_alloc = write_free & (~write_free + WRITE_ONE);
  wire rd_ok = rq_valid && !(|rq_read_match) && !(|rq_write_match);
  wire wr_ok = wq_valid && !(|wq_read_match) && !(|wq_write_match) && (|write_free);

  // send stage
  reg send_valid_q;
  reg send_write_q;
  reg send_two_q;
  reg send_beat_q;
  reg send_half_q;
  reg [YL2_LINE_W-1:0] send_line_q;
  reg [YL2_DATA_W-1:0] send_data0_q;
  reg [YL2_DATA_W-1:0] send_data1_q;
  reg [YL2_STRB_W-1:0] send_mask0_q;
  reg [YL2_STRB_W-1:0] send_mask1_q;
  reg prefer_write_q;

  wire [YL2_BANKS-1:0] credit_avail;
  wire [YL2_BANK_W-1:0] send_bank = send_line_q[YL2_BANK_W-1:0];
  wire send_credit_ok = send_beat_q || credit_avail[send_bank];
  wire send_transfer = io_req_valid && xb_req_ready;
  wire send_done = send_transfer && io_req_last;
  wire load = !send_valid_q || send_done;
  wire pick_write = wr_ok && (!rd_ok || prefer_write_q);
  wire pick_read = rd_ok && !pick_write;

  assign rq_ready = load && pick_read;
  assign wq_ready = load && pick_write;

  // a write touching one half of the line goes as one beat at that half
  wire [YL2_STRB_W-1:0] wq_mask_low = wq_mask[YL2_STRB_W-1:0];
  wire [YL2_STRB_W-1:0] wq_mask_high = wq_mask[YL2_LINE_STRB_W-1:YL2_STRB_W];
  wire wq_two = (|wq_mask_low) && (|wq_mask_high);
  wire wq_high_only = !(|wq_mask_low) && (|wq_mask_high);

  always @(posedge clk) begin
    if (rq_ready) begin
      send_line_q <= rq_line;
    end else if (wq_ready) begin
      send_line_q <= wq_line;
      send_data0_q <= wq_high_only ? wq_data[YL2_LINE_DATA_W-1:YL2_DATA_W] : wq_data[YL2_DATA_W-1:0];
      send_data1_q <= wq_data[YL2_LINE_DATA_W-1:YL2_DATA_W];
      send_mask0_q <= wq_high_only ? wq_mask_high : wq_mask_low;
      send_mask1_q <= wq_mask_high;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_valid_q   <= 1'b0;
      send_write_q   <= 1'b0;
      send_two_q     <= 1'b0;
      send_beat_q    <= 1'b0;
      send_half_q    <= 1'b0;
      prefer_write_q <= 1'b0;
    end else begin
      if (load) begin
        send_valid_q <= rq_ready || wq_ready;
        send_write_q <= wq_ready;
        send_two_q   <= wq_ready && wq_two;
        send_half_q  <= wq_ready && wq_high_only;
        send_beat_q  <= 1'b0;
        if (rq_ready || wq_ready) prefer_write_q <= !wq_ready;
      end else if (send_transfer) begin
        send_beat_q <= 1'b1;
      end
    end
  end

  wire [YL2_ADDR_W-1:0] send_addr = {send_line_q, send_half_q, {YL2_OFFSET_W - 1{1'b0}}};

  assign io_req_valid = send_valid_q && send_credit_ok;
  assign io_req_bank = send_bank;
  assign io_req_hdr[YL2_REQ_ADDR_LSB+:YL2_ADDR_W] = send_addr;
  assign io_req_hdr[YL2_REQ_OPC_LSB+:YL2_OPC_W] = send_write_q ? YL2_OPC_WRITE_UNCACHED :
      YL2_OPC_READ_UNCACHED;
  assign io_req_hdr[YL2_REQ_AMO_LSB+:YL2_AMO_W] = {YL2_AMO_W{1'b0}};
  assign io_req_hdr[YL2_REQ_SIZE64_BIT] = 1'b0;
  assign io_req_hdr[YL2_REQ_TWO_BEATS_BIT] = send_two_q;
  assign io_req_hdr[YL2_REQ_SRC_LSB+:YL2_SRC_W] = YL2_SRC_IO;
  assign io_req_data = send_beat_q ? send_data1_q : send_data0_q;
  assign io_req_mask = !send_write_q ? {YL2_STRB_W{1'b0}} : send_beat_q ? send_mask1_q : send_mask0_q;
  assign io_req_poison = 1'b0;
  assign io_req_last = !send_two_q || send_beat_q;

  // request credits per bank
  genvar b;
  generate
    for (b = 0; b < YL2_BANKS; b = b + 1) begin : gen_credit
      localparam [YL2_BANK_W-1:0] BANK_ID = b;

      /* verilator lint_off UNUSEDSIGNAL */
      wire [2:0] credit_count;
      /* verilator lint_on UNUSEDSIGNAL */

      yl2_credit #(
          .MAX(YL2_REQ_SLOTS)
      ) u_req_credit (
          .clk  (clk),
          .rst_n(rst_n),
          .take (send_transfer && !send_beat_q && (send_bank == BANK_ID)),
          .give (xb_req_credit[b]),
          .avail(credit_avail[b]),
          .count(credit_count)
      );
    end
  endgenerate

  // grants find their line among those in flight
  reg [SLOT_W-1:0] gd_slot;
  reg [SLOT_W-1:0] gn_slot;
  reg [TXN_W-1:0] gn_txn;
  integer i;
  always @(*) begin
    gd_slot = {SLOT_W{1'b0}};
    gn_slot = {SLOT_W{1'b0}};
    gn_txn  = {TXN_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (gd_read_match[i]) gd_slot = gd_slot | i[SLOT_W-1:0];
      if (gn_read_match[i]) gn_slot = gn_slot | i[SLOT_W-1:0];
    end
    for (i = 0; i < WRITES; i = i + 1) begin
      if (gn_write_match[i]) gn_txn = gn_txn | write_txn_q[i];
    end
  end

  assign fill_valid  = gd_valid && (|gd_read_match);
  assign fill_slot   = gd_slot;
  assign fill_beat   = gd_beat;
  assign fill_data   = gd_data;
  assign fill_poison = gd_poison;
  assign fill_error  = gd_error;
  assign fail_valid  = gn_valid && (|gn_read_match);
  assign fail_slot   = gn_slot;
  assign done_valid  = gn_valid && (|gn_write_match);
  assign done_txn    = gn_txn;
  assign done_error  = gn_error;

  // in-flight entries, set when a request enters the send stage and cleared by its grant
  generate
    for (e = 0; e < SLOTS; e = e + 1) begin : gen_read_entry
      localparam [SLOT_W-1:0] SLOT_ID = e;

      wire take = rq_ready && (rq_slot == SLOT_ID);
      wire clear = (gd_valid && gd_last && gd_read_match[e]) || (gn_valid && gn_read_match[e]);

      always @(posedge clk) begin
        if (take) read_line_q[e] <= rq_line;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_valid_q[e] <= 1'b0;
        end else if (take) begin
          read_valid_q[e] <= 1'b1;
        end else if (clear) begin
          read_valid_q[e] <= 1'b0;
        end
      end
    end

    for (e = 0; e < WRITES; e = e + 1) begin : gen_write_entry
      wire take = wq_ready && write_alloc[e];

      always @(posedge clk) begin
        if (take) begin
          write_line_q[e] <= wq_line;
          write_txn_q[e]  <= wq_txn;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_valid_q[e] <= 1'b0;
        end else if (take) begin
          write_valid_q[e] <= 1'b1;
        end else if (gn_valid && gn_write_match[e]) begin
          write_valid_q[e] <= 1'b0;
        end
      end
    end
  endgenerate

endmodule
