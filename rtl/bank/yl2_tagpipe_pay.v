module yl2_tagpipe_pay (
    input clk,
    input rst_n,

    input         xb_req_valid,
    input [255:0] xb_req_data,
    input [ 31:0] xb_req_mask,
    input         xb_req_poison,
    input [  5:0] req_slot,
    input         req_open,
    input         req_beat,

    input         xb_evict_valid,
    input [255:0] xb_evict_data,
    input         xb_evict_poison,
    input [  5:0] evict_slot,
    input         evict_open,

    input       done_valid_t3,
    input [5:0] done_slot_t3,

    output [511:0] payload_data_t4,
    output [ 63:0] payload_mask_t4,
    output [  1:0] payload_poison_t4
);

  // the shared constants are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REQ_SLOTS = YL2_SRCS * YL2_REQ_SLOTS;
  localparam EVICT_SLOTS = YL2_CORES * YL2_EVICT_SLOTS;
  localparam SLOT_W = 6;
  localparam REQ_ROW_W = YL2_LINE_DATA_W + YL2_LINE_STRB_W + YL2_BEATS;
  localparam EVICT_ROW_W = YL2_LINE_DATA_W + YL2_BEATS;
  localparam MASK_LSB = YL2_LINE_DATA_W;
  localparam POISON_LSB = YL2_LINE_DATA_W + YL2_LINE_STRB_W;

  wire                   evict_beat = evict_open;

  // payload arrays
  wire [  REQ_ROW_W-1:0] req_row_data;
  wire [  REQ_ROW_W-1:0] req_row_mask;
  wire [EVICT_ROW_W-1:0] evict_row_data;
  wire [EVICT_ROW_W-1:0] evict_row_mask;
  wire [  REQ_ROW_W-1:0] req_read;
  wire [EVICT_ROW_W-1:0] evict_read;

  // a message's first beat also clears the byte mask and poison of the other beat
  assign req_row_data = {
    req_beat ? {xb_req_poison, 1'b0} : {1'b0, xb_req_poison},
    req_beat ? {xb_req_mask, 32'd0} : {32'd0, xb_req_mask},
    xb_req_data,
    xb_req_data
  };
  assign req_row_mask = {
    req_open ? {req_beat, !req_beat} : 2'b11,
    req_open ? {{32{req_beat}}, {32{!req_beat}}} : {64{1'b1}},
    {256{req_beat}},
    {256{!req_beat}}
  };
  assign evict_row_data = {
    evict_beat ? {xb_evict_poison, 1'b0} : {1'b0, xb_evict_poison}, xb_evict_data, xb_evict_data
  };
  assign evict_row_mask = {
    evict_open ? {evict_beat, !evict_beat} : 2'b11, {256{evict_beat}}, {256{!evict_beat}}
  };

  wire              read_evict = (done_slot_t3 >= REQ_SLOTS);
  wire [SLOT_W-1:0] evict_read_offset = done_slot_t3 - REQ_SLOTS[SLOT_W-1:0];
  wire [SLOT_W-1:0] evict_write_offset = evict_slot - REQ_SLOTS[SLOT_W-1:0];
  wire [       1:0] unused_offset_bits = evict_read_offset[5:4] | evict_write_offset[5:4];
  reg               read_evict_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_evict_q <= 1'b0;
    end else if (done_valid_t3) begin
      read_evict_q <= read_evict;
    end
  end

  yl2_ram_1r1w #(
      .WIDTH(REQ_ROW_W),
      .DEPTH(REQ_SLOTS)
  ) u_req_payload (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (done_valid_t3 && !read_evict),
      .raddr(done_slot_t3),
      .rdata(req_read),
      .wen  (xb_req_valid),
      .waddr(req_slot),
      .wdata(req_row_data),
      .wmask(req_row_mask)
  );

  yl2_ram_1r1w #(
      .WIDTH(EVICT_ROW_W),
      .DEPTH(EVICT_SLOTS)
  ) u_evict_payload (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (done_valid_t3 && read_evict),
      .raddr(evict_read_offset[3:0]),
      .rdata(evict_read),
      .wen  (xb_evict_valid),
      .waddr(evict_write_offset[3:0]),
      .wdata(evict_row_data),
      .wmask(evict_row_mask)
  );

  assign payload_data_t4 = read_evict_q ? evict_read[YL2_LINE_DATA_W-1:0] :
      req_read[YL2_LINE_DATA_W-1:0];
  assign payload_mask_t4 = read_evict_q ? {YL2_LINE_STRB_W{1'b1}} :
      req_read[MASK_LSB+:YL2_LINE_STRB_W];
  assign payload_poison_t4 = read_evict_q ? evict_read[YL2_LINE_DATA_W+:YL2_BEATS] :
      req_read[POISON_LSB+:YL2_BEATS];

endmodule
