module yl2_csr_errlog #(
    parameter SETS = 512
) (
    input              clk,
    input              rst_n,
    input      [  3:0] bk_err_valid,
    input      [  3:0] bk_err_lost,
    input      [191:0] bk_err_lost_addr,
    input      [ 15:0] bk_err_kind,
    input      [191:0] bk_err_addr,
    input      [ 15:0] bk_err_way,
    input      [ 31:0] bk_err_syndrome,
    input      [  3:0] bk_err_beat,
    input              clear,
    output reg         log_valid,
    output reg         log_overflow,
    output reg [  3:0] log_kind,
    output reg [  1:0] log_bank,
    output reg [  3:0] log_way,
    output reg         log_beat,
    output reg [  7:0] log_syndrome,
    output reg [ 47:0] log_addr,
    output     [  8:0] log_set,
    output reg         lost_valid,
    output reg [ 47:0] lost_addr,
    output             hit_data,
    output             hit_fatal,
    output             hit_read_response,
    output             hit_write_response,
    output             hit_overflow
);

  `include "yl2_defs.vh"

  localparam SW = $clog2(SETS);
  localparam SET_LSB = YL2_OFFSET_W + YL2_BANK_W;
  localparam SET_FIELD_W = 9;
  localparam [SET_FIELD_W-1:0] SET_MASK = (1 << SW) - 1;
  localparam KIND_W = YL2_ERR_KIND_W;
  localparam SYNDROME_W = 8;

  // stage 1: bank events, corrected kinds dropped
  reg  [           YL2_BANKS-1:0] event_valid_q;
  reg  [           YL2_BANKS-1:0] event_lost_q;
  reg  [YL2_BANKS*YL2_ADDR_W-1:0] event_lost_addr_q;
  reg  [    YL2_BANKS*KIND_W-1:0] event_kind_q;
  reg  [YL2_BANKS*YL2_ADDR_W-1:0] event_addr_q;
  reg  [ YL2_BANKS*YL2_WAY_W-1:0] event_way_q;
  reg  [YL2_BANKS*SYNDROME_W-1:0] event_syndrome_q;
  reg  [           YL2_BANKS-1:0] event_beat_q;

  wire [           YL2_BANKS-1:0] loggable;
  wire [           YL2_BANKS-1:0] is_data;
  wire [           YL2_BANKS-1:0] is_fatal;
  wire [           YL2_BANKS-1:0] is_read_response;
  wire [           YL2_BANKS-1:0] is_write_response;

  genvar b;
  generate
    for (b = 0; b < YL2_BANKS; b = b + 1) begin : gen_kind
      wire [KIND_W-1:0] kind = bk_err_kind[b*KIND_W+:KIND_W];
      assign is_data[b] = kind == YL2_ERR_DATA_UNCORR;
      assign is_fatal[b] = kind == YL2_ERR_FATAL;
      assign is_read_response[b] = kind == YL2_ERR_READ_RESP;
      assign is_write_response[b] = kind == YL2_ERR_WRITE_RESP;
      assign loggable[b] = bk_err_valid[b] &&
          (is_data[b] || is_fatal[b] || is_read_response[b] || is_write_response[b]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q    <= {YL2_BANKS{1'b0}};
      event_lost_q     <= {YL2_BANKS{1'b0}};
      event_lost_addr_q <= {(YL2_BANKS * YL2_ADDR_W) {1'b0}};
      event_kind_q     <= {(YL2_BANKS * KIND_W) {1'b0}};
      event_addr_q     <= {(YL2_BANKS * YL2_ADDR_W) {1'b0}};
      event_way_q      <= {(YL2_BANKS * YL2_WAY_W) {1'b0}};
      event_syndrome_q <= {(YL2_BANKS * SYNDROME_W) {1'b0}};
      event_beat_q     <= {YL2_BANKS{1'b0}};
    end else begin
      event_valid_q    <= loggable;
      event_lost_q     <= bk_err_lost;
      event_lost_addr_q <= bk_err_lost_addr;
      event_kind_q     <= bk_err_kind;
      event_addr_q     <= bk_err_addr;
      event_way_q      <= bk_err_way;
      event_syndrome_q <= bk_err_syndrome;
      event_beat_q     <= bk_err_beat;
    end
  end

  // lowest bank first
  reg [YL2_BANK_W-1:0] first_bank;
  integer bank;
  always @(*) begin
    first_bank = {YL2_BANK_W{1'b0}};
    for (bank = YL2_BANKS - 1; bank >= 0; bank = bank - 1) begin
      if (event_valid_q[bank]) first_bank = bank[YL2_BANK_W-1:0];
    end
  end

  wire any_event = |event_valid_q;
  wire several_events = (event_valid_q & (event_valid_q - 4'd1)) != 4'd0;
  wire log_open = !log_valid || clear;

  // A bank raises its lost flag only beside an event of its own, so a lost error
  // always finds the log holding or taking an older one and counts as overflow.
  wire any_lost = |event_lost_q;

  // a clear in the cycle of a new error empties the log first, so that error is kept
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid    <= 1'b0;
      log_overflow <= 1'b0;
      log_kind     <= {KIND_W{1'b0}};
      log_bank     <= {YL2_BANK_W{1'b0}};
      log_way      <= {YL2_WAY_W{1'b0}};
      log_beat     <= 1'b0;
      log_syndrome <= {SYNDROME_W{1'b0}};
      log_addr     <= {YL2_ADDR_W{1'b0}};
    end else begin
      if (clear) begin
        log_valid    <= 1'b0;
        log_overflow <= 1'b0;
        log_kind     <= {KIND_W{1'b0}};
        log_bank     <= {YL2_BANK_W{1'b0}};
        log_way      <= {YL2_WAY_W{1'b0}};
        log_beat     <= 1'b0;
        log_syndrome <= {SYNDROME_W{1'b0}};
        log_addr     <= {YL2_ADDR_W{1'b0}};
      end
      if (any_event && log_open) begin
        log_valid    <= 1'b1;
        log_overflow <= several_events || any_lost;
        log_kind     <= event_kind_q[first_bank*KIND_W+:KIND_W];
        log_bank     <= first_bank;
        log_way      <= event_way_q[first_bank*YL2_WAY_W+:YL2_WAY_W];
        log_beat     <= event_beat_q[first_bank];
        log_syndrome <= event_syndrome_q[first_bank*SYNDROME_W+:SYNDROME_W];
        log_addr     <= event_addr_q[first_bank*YL2_ADDR_W+:YL2_ADDR_W];
      end else if (any_event) begin
        log_overflow <= 1'b1;
      end
    end
  end

  // first lost error since the clear, lowest bank first
  reg [YL2_BANK_W-1:0] lost_bank;
  integer lost_index;
  always @(*) begin
    lost_bank = {YL2_BANK_W{1'b0}};
    for (lost_index = YL2_BANKS - 1; lost_index >= 0; lost_index = lost_index - 1) begin
      if (event_lost_q[lost_index]) lost_bank = lost_index[YL2_BANK_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_valid <= 1'b0;
      lost_addr  <= {YL2_ADDR_W{1'b0}};
    end else begin
      if (clear) begin
        lost_valid <= 1'b0;
        lost_addr  <= {YL2_ADDR_W{1'b0}};
      end
      if (any_lost && (!lost_valid || clear)) begin
        lost_valid <= 1'b1;
        lost_addr  <= event_lost_addr_q[lost_bank*YL2_ADDR_W+:YL2_ADDR_W];
      end
    end
  end

  // status events
  wire [YL2_BANKS-1:0] staged_data;
  wire [YL2_BANKS-1:0] staged_fatal;
  wire [YL2_BANKS-1:0] staged_read_response;
  wire [YL2_BANKS-1:0] staged_write_response;

  generate
    for (b = 0; b < YL2_BANKS; b = b + 1) begin : gen_hit
      wire [KIND_W-1:0] kind = event_kind_q[b*KIND_W+:KIND_W];
      assign staged_data[b]           = event_valid_q[b] && kind == YL2_ERR_DATA_UNCORR;
      assign staged_fatal[b]          = event_valid_q[b] && kind == YL2_ERR_FATAL;
      assign staged_read_response[b]  = event_valid_q[b] && kind == YL2_ERR_READ_RESP;
      assign staged_write_response[b] = event_valid_q[b] && kind == YL2_ERR_WRITE_RESP;
    end
  endgenerate

  assign hit_data           = |staged_data;
  assign hit_fatal          = |staged_fatal;
  assign hit_read_response  = |staged_read_response;
  assign hit_write_response = |staged_write_response;
  assign hit_overflow       = any_event && (!log_open || several_events || any_lost);

  assign log_set            = log_addr[SET_LSB+:SET_FIELD_W] & SET_MASK;

endmodule
