module yl2_rr_limit_formal (
    input clk,
    input rst_n,
    input check,
    input [5:0] pick,
    input waiting,
    input advance,
    input granted,
    input [32:0] priority_mask
);

  localparam ENTRIES = 33;
  localparam LIMIT = ENTRIES - 1;

  // grants to other entries while the chosen one keeps requesting
  reg [5:0] passed_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) passed_q <= 6'd0;
    else if (!waiting || (advance && granted)) passed_q <= 6'd0;
    else if (advance) passed_q <= passed_q + 6'd1;
  end

  // The mask has every bit at and above the pointer set, so the pointer is the number of clear
  // bits. A clear mask stands for pointer 0, since the arbiter then falls back to the lowest
  // request.
  reg [5:0] pointer;
  integer i;
  always @(*) begin
    pointer = 6'd0;
    for (i = 0; i < ENTRIES; i = i + 1) if (!priority_mask[i]) pointer = pointer + 6'd1;
  end

  wire [6:0] ahead = priority_mask[pick] ? {1'b0, pick} - {1'b0, pointer} :
      7'd33 - {1'b0, pointer} + {1'b0, pick};
  wire mask_contiguous = ((priority_mask << 1) & ~priority_mask) == 33'd0;

  always @(*) begin
    if (check) begin
      mask_is_suffix : assert (mask_contiguous);
      passes_and_distance : assert (!waiting || {1'b0, passed_q} + ahead <= LIMIT);
      passed_within_limit : assert (passed_q <= LIMIT);
    end
  end

endmodule
