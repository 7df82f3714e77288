module yl2_live_wait_formal #(
    parameter STALL = 1,
    parameter LIMIT = 32
) (
    input clk,
    input rst_n,
    input check,
    input start,
    input pending,
    input finished,
    input [5:0] passed,
    input [7:0] run,
    output reg [11:0] elapsed_q
);

  localparam BOUND = (STALL + 1) * LIMIT + STALL + 1;

  // cycles in which the step is pending, from the allocation on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) elapsed_q <= 12'd0;
    else if (start) elapsed_q <= 12'd0;
    else if (pending && elapsed_q != 12'hfff) elapsed_q <= elapsed_q + 12'd1;
  end

  // Every pending cycle is a pass of the arbiter or a cycle of the current stall, and a stall
  // ends within STALL cycles, so the wait is ranked by both.
  wire [13:0] rank = (STALL + 1) * {8'd0, passed} + {6'd0, run};

  always @(*) begin
    if (check) begin
      wait_ranked : assert (!pending || {2'b00, elapsed_q} <= rank);
      wait_within_bound : assert (elapsed_q <= BOUND);
      wait_once : assert (pending || finished || elapsed_q == 12'd0);
      finished_not_pending : assert (!finished || !pending);
    end
  end

endmodule
