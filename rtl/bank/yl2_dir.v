module yl2_dir #(
    parameter SETS = 512
) (
    input                                 clk,
    input                                 rst_n,
    input                                 tp_dir_ren_t0,
    input      [        $clog2(SETS)-1:0] tp_dir_raddr_t0,
    output     [16*(48-$clog2(SETS))-1:0] dir_tag_code_t1,
    output     [               16*21-1:0] dir_state_code_t1,
    output     [                    15:0] dir_oos_t1,
    input                                 tp_dir_wen,
    input      [        $clog2(SETS)-1:0] tp_dir_waddr,
    input      [                    15:0] tp_dir_tag_wmask,
    input      [16*(41-$clog2(SETS))-1:0] tp_dir_tag_wdata,
    input      [                    15:0] tp_dir_state_wmask,
    input      [               16*15-1:0] tp_dir_state_wdata,
    input      [                    15:0] tp_dir_oos_wmask,
    input      [                    15:0] tp_dir_oos_wdata,
    output reg                            dir_init_done
);

  // the shared constants are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SW = $clog2(SETS);
  localparam WAYS = YL2_WAYS;
  localparam TAG_DATA_W = 41 - SW;
  localparam TAG_CODE_W = TAG_DATA_W + YL2_WORD_CHECK_W;
  localparam STATE_CODE_W = YL2_DIR_W + YL2_DIR_CHECK_W;
  localparam TAG_ROW_W = WAYS * TAG_CODE_W;
  localparam STATE_ROW_W = WAYS * STATE_CODE_W;
  localparam integer LAST = SETS - 1;
  localparam [SW-1:0] LAST_SET = LAST[SW-1:0];
  localparam [SW-1:0] SET_ONE = 1;

  // initialization walk
  reg [SW-1:0] walk_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_set      <= {SW{1'b0}};
      dir_init_done <= 1'b0;
    end else if (!dir_init_done) begin
      walk_set <= walk_set + SET_ONE;
      if (walk_set == LAST_SET) dir_init_done <= 1'b1;
    end
  end

  // write port, the walk writes invalid ways with zero data
  wire write_en = !dir_init_done || tp_dir_wen;
  wire [SW-1:0] write_set = dir_init_done ? tp_dir_waddr : walk_set;
  wire [WAYS-1:0] tag_way_mask = dir_init_done ? tp_dir_tag_wmask : {WAYS{1'b1}};
  wire [WAYS-1:0] state_way_mask = dir_init_done ? tp_dir_state_wmask : {WAYS{1'b1}};
  wire [WAYS-1:0] oos_mask = dir_init_done ? tp_dir_oos_wmask : {WAYS{1'b1}};
  wire [WAYS-1:0] oos_data = dir_init_done ? tp_dir_oos_wdata : {WAYS{1'b0}};
  wire [WAYS*TAG_DATA_W-1:0] tag_data = dir_init_done ? tp_dir_tag_wdata : {WAYS * TAG_DATA_W{1'b0}};
  wire [WAYS*YL2_DIR_W-1:0] state_data = dir_init_done ? tp_dir_state_wdata : {WAYS * YL2_DIR_W{1'b0}};

  wire [TAG_ROW_W-1:0] tag_code;
  wire [TAG_ROW_W-1:0] tag_bit_mask;
  wire [STATE_ROW_W-1:0] state_code;
  wire [STATE_ROW_W-1:0] state_bit_mask;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      yl2_secded_enc #(
          .DATA_W (TAG_DATA_W),
          .CHECK_W(YL2_WORD_CHECK_W)
      ) u_tag_enc (
          .data_in (tag_data[way*TAG_DATA_W+:TAG_DATA_W]),
          .code_out(tag_code[way*TAG_CODE_W+:TAG_CODE_W])
      );

      yl2_secded_enc #(
          .DATA_W (YL2_DIR_W),
          .CHECK_W(YL2_DIR_CHECK_W)
      ) u_state_enc (
          .data_in (state_data[way*YL2_DIR_W+:YL2_DIR_W]),
          .code_out(state_code[way*STATE_CODE_W+:STATE_CODE_W])
      );

      assign tag_bit_mask[way*TAG_CODE_W+:TAG_CODE_W] = {TAG_CODE_W{tag_way_mask[way]}};
      assign state_bit_mask[way*STATE_CODE_W+:STATE_CODE_W] = {STATE_CODE_W{state_way_mask[way]}};
    end
  endgenerate

  // arrays
  wire [  TAG_ROW_W-1:0] tag_rdata;
  wire [STATE_ROW_W-1:0] state_rdata;
  wire [       WAYS-1:0] oos_rdata;

  yl2_ram_1r1w #(
      .WIDTH(TAG_ROW_W),
      .DEPTH(SETS)
  ) u_tag_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (tp_dir_ren_t0),
      .raddr(tp_dir_raddr_t0),
      .rdata(tag_rdata),
      .wen  (write_en),
      .waddr(write_set),
      .wdata(tag_code),
      .wmask(tag_bit_mask)
  );

  yl2_ram_1r1w #(
      .WIDTH(STATE_ROW_W),
      .DEPTH(SETS)
  ) u_state_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (tp_dir_ren_t0),
      .raddr(tp_dir_raddr_t0),
      .rdata(state_rdata),
      .wen  (write_en),
      .waddr(write_set),
      .wdata(state_code),
      .wmask(state_bit_mask)
  );

  yl2_ram_1r1w #(
      .WIDTH(WAYS),
      .DEPTH(SETS)
  ) u_oos_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (tp_dir_ren_t0),
      .raddr(tp_dir_raddr_t0),
      .rdata(oos_rdata),
      .wen  (write_en),
      .waddr(write_set),
      .wdata(oos_data),
      .wmask(oos_mask)
  );

  // A write issued in the cycle the row comes out of the array is merged into
  // it, so the row handed to T2 holds every write up to that cycle.
  reg [SW-1:0] read_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_set_q <= {SW{1'b0}};
    end else if (tp_dir_ren_t0) begin
      read_set_q <= tp_dir_raddr_t0;
    end
  end

  wire late_write = write_en && (write_set == read_set_q);

  assign dir_tag_code_t1 = late_write ? (tag_rdata & ~tag_bit_mask) | (tag_code & tag_bit_mask) : tag_rdata;
  assign dir_state_code_t1 = late_write ?
      (state_rdata & ~state_bit_mask) | (state_code & state_bit_mask) : state_rdata;
  assign dir_oos_t1 = late_write ? (oos_rdata & ~oos_mask) | (oos_data & oos_mask) : oos_rdata;

endmodule
