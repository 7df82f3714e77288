module yl2_data_lbuf #(
    parameter WIDTH    = 64,
    parameter LB_BEATS = 16,
    parameter SUBS     = 4
) (
    input clk,

    input                        fill_write,
    input [$clog2(LB_BEATS)-1:0] fill_slot,
    input [           WIDTH-1:0] fill_data,
    input                        snoop_write,
    input [$clog2(LB_BEATS)-1:0] snoop_slot,
    input [           WIDTH-1:0] snoop_data,

    input      [SUBS*LB_BEATS-1:0] sub_pick,
    output reg [   SUBS*WIDTH-1:0] sub_data,

    input                         lane_load,
    input  [$clog2(LB_BEATS)-1:0] lane_slot,
    input                         lane_array,
    input  [    $clog2(SUBS)-1:0] lane_sub,
    input  [      SUBS*WIDTH-1:0] sub_lane_data,
    output [           WIDTH-1:0] gntd_data,

    input  [$clog2(SUBS)-1:0] wb_sub,
    input  [  SUBS*WIDTH-1:0] sub_wb_data,
    output [       WIDTH-1:0] wb_data
);

  reg [WIDTH-1:0] beat_data[0:LB_BEATS-1];
  reg [WIDTH-1:0] lane_data_q;

  // beat writes, snoop data in the high slots
  always @(posedge clk) begin
    if (fill_write) beat_data[fill_slot] <= fill_data;
    if (snoop_write) beat_data[snoop_slot] <= snoop_data;
  end

  // beat chosen for each sub-bank, at most one bit of a pick set
  always @(*) begin : sub_select
    integer k;
    integer s;
    for (k = 0; k < SUBS; k = k + 1) begin
      sub_data[k*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      for (s = 0; s < LB_BEATS; s = s + 1) begin
        if (sub_pick[k*LB_BEATS+s])
          sub_data[k*WIDTH+:WIDTH] = sub_data[k*WIDTH+:WIDTH] | beat_data[s];
      end
    end
  end

  // grant lane
  always @(posedge clk) begin
    if (lane_load) lane_data_q <= beat_data[lane_slot];
  end

  assign gntd_data = lane_array ? sub_lane_data[lane_sub*WIDTH+:WIDTH] : lane_data_q;

  // victim beats
  assign wb_data   = sub_wb_data[wb_sub*WIDTH+:WIDTH];

endmodule
