module yl2_csr_count (
    input          clk,
    input          rst_n,
    input  [179:0] bk_event,
    input  [  7:0] pf_drop_valid,
    input  [ 15:0] pf_drop_bank,
    input          clear,
    input  [  1:0] select_bank,
    input  [  3:0] select_event,
    input          sample,
    input          low_read_done,
    output [ 31:0] select_low,
    output [ 15:0] select_high
);

  `include "yl2_defs.vh"

  localparam COUNT_W = 48;
  localparam LOW_W = 32;
  localparam HIGH_W = COUNT_W - LOW_W;
  localparam INC_W = 4;
  localparam COUNTERS = YL2_BANKS * YL2_EVT_N;
  localparam SLOTS = YL2_BANKS * 16;
  localparam SLOT_W = 6;
  localparam EVENT_BITS = YL2_EVT_N * YL2_EVT_INC_W;

  // stage 1: bank and prefetcher inputs
  reg  [YL2_BANKS*EVENT_BITS-1:0] event_q;
  reg  [           YL2_CORES-1:0] drop_valid_q;
  reg  [YL2_CORES*YL2_BANK_W-1:0] drop_bank_q;

  // counters and high halves sampled by low reads
  wire [    COUNTERS*COUNT_W-1:0] count_all;
  wire [     COUNTERS*HIGH_W-1:0] shadow_all;
  wire [             COUNT_W-1:0] slot_count                                [    0:SLOTS-1];
  wire [              HIGH_W-1:0] slot_shadow                               [    0:SLOTS-1];
  wire [               INC_W-1:0] drop_count                                [0:YL2_BANKS-1];

  // read sample
  reg  [              HIGH_W-1:0] sample_high_q;
  reg  [              SLOT_W-1:0] sample_slot_q;
  wire [              SLOT_W-1:0] select_slot = {select_bank, select_event};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q      <= {(YL2_BANKS * EVENT_BITS) {1'b0}};
      drop_valid_q <= {YL2_CORES{1'b0}};
      drop_bank_q  <= {(YL2_CORES * YL2_BANK_W) {1'b0}};
    end else begin
      event_q      <= bk_event;
      drop_valid_q <= pf_drop_valid;
      drop_bank_q  <= pf_drop_bank;
    end
  end

  // throttle drops per bank
  genvar b;
  genvar e;
  generate
    for (b = 0; b < YL2_BANKS; b = b + 1) begin : gen_drop
      localparam [YL2_BANK_W-1:0] BANK = b;
      reg [INC_W-1:0] total;
      integer core;
      always @(*) begin
        total = {INC_W{1'b0}};
        for (core = 0; core < YL2_CORES; core = core + 1) begin
          if (drop_valid_q[core] && drop_bank_q[core*YL2_BANK_W+:YL2_BANK_W] == BANK) begin
            total = total + {{(INC_W - 1) {1'b0}}, 1'b1};
          end
        end
      end
      assign drop_count[b] = total;
    end
  endgenerate

  generate
    for (b = 0; b < YL2_BANKS; b = b + 1) begin : gen_bank
      for (e = 0; e < YL2_EVT_N; e = e + 1) begin : gen_event
        localparam INDEX = b * YL2_EVT_N + e;
        localparam integer SLOT_NUM = b * 16 + e;
        localparam [SLOT_W-1:0] SLOT = SLOT_NUM[SLOT_W-1:0];
        wire [YL2_EVT_INC_W-1:0] field = event_q[b*EVENT_BITS+e*YL2_EVT_INC_W+:YL2_EVT_INC_W];
        wire [INC_W-1:0] bank_inc = {{(INC_W - YL2_EVT_INC_W) {1'b0}}, field};
        wire [INC_W-1:0] inc = (e == YL2_EVT_PREF_DROPPED) ? bank_inc + drop_count[b] : bank_inc;
        reg [INC_W-1:0] inc_q;
        reg [COUNT_W-1:0] count_q;
        reg [HIGH_W-1:0] shadow_q;

        // a clear also drops the increments already staged, which belong to earlier cycles
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            inc_q   <= {INC_W{1'b0}};
            count_q <= {COUNT_W{1'b0}};
          end else if (clear) begin
            inc_q   <= {INC_W{1'b0}};
            count_q <= {COUNT_W{1'b0}};
          end else begin
            inc_q <= inc;
            if (inc_q != {INC_W{1'b0}}) begin
              count_q <= count_q + {{(COUNT_W - INC_W) {1'b0}}, inc_q};
            end
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            shadow_q <= {HIGH_W{1'b0}};
          end else if (low_read_done && sample_slot_q == SLOT) begin
            shadow_q <= sample_high_q;
          end
        end

        assign count_all[INDEX*COUNT_W+:COUNT_W] = count_q;
        assign shadow_all[INDEX*HIGH_W+:HIGH_W]  = shadow_q;
      end
    end
  endgenerate

  // read view by {bank, event}, event 15 is a hole
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : gen_slot
      if ((slot % 16) < YL2_EVT_N) begin : gen_used
        localparam INDEX = (slot / 16) * YL2_EVT_N + (slot % 16);
        assign slot_count[slot]  = count_all[INDEX*COUNT_W+:COUNT_W];
        assign slot_shadow[slot] = shadow_all[INDEX*HIGH_W+:HIGH_W];
      end else begin : gen_hole
        assign slot_count[slot]  = {COUNT_W{1'b0}};
        assign slot_shadow[slot] = {HIGH_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_high_q <= {HIGH_W{1'b0}};
      sample_slot_q <= {SLOT_W{1'b0}};
    end else if (sample) begin
      sample_high_q <= slot_count[select_slot][COUNT_W-1:LOW_W];
      sample_slot_q <= select_slot;
    end
  end

  assign select_low  = slot_count[select_slot][LOW_W-1:0];
  assign select_high = slot_shadow[select_slot];

endmodule
