module yl2_data_alu (
    old_beat,
    operand_beat,
    amo_op,
    amo_size,
    amo_offset,
    new_beat
);

  // the shared constants are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = 64;
  localparam LANES = YL2_DATA_W / LANE_W;
  localparam HALF_W = LANE_W / 2;

  input [YL2_DATA_W-1:0] old_beat;
  input [YL2_DATA_W-1:0] operand_beat;
  input [YL2_AMO_W-1:0] amo_op;
  input amo_size;
  // operands are aligned to their size, so the byte bits are not used
  /* verilator lint_off UNUSEDSIGNAL */
  input [YL2_OFFSET_W-2:0] amo_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  output [YL2_DATA_W-1:0] new_beat;

  // operand selection
  wire [1:0] lane_index = amo_offset[4:3];
  wire upper_half = amo_offset[2];
  wire [LANE_W-1:0] old_lane = old_beat[lane_index*LANE_W+:LANE_W];
  wire [LANE_W-1:0] operand_lane = operand_beat[lane_index*LANE_W+:LANE_W];
  wire [HALF_W-1:0] old_word = upper_half ? old_lane[LANE_W-1:HALF_W] : old_lane[HALF_W-1:0];
  wire [HALF_W-1:0] operand_word = upper_half ? operand_lane[LANE_W-1:HALF_W] : operand_lane[HALF_W-1:0];

  // 32-bit operations run on 64 bits, extended by the signedness of the compare
  wire is_signed = (amo_op == YL2_AMO_MIN) || (amo_op == YL2_AMO_MAX);
  wire [LANE_W-1:0] a = amo_size ? old_lane : {{HALF_W{is_signed & old_word[HALF_W-1]}}, old_word};
  wire [LANE_W-1:0] b = amo_size ? operand_lane : {{HALF_W{is_signed & operand_word[HALF_W-1]}}, operand_word};
  wire a_less = is_signed ? ($signed(a) < $signed(b)) : (a < b);

  reg [LANE_W-1:0] result;
  always @(*) begin
    case (amo_op)
      YL2_AMO_SWAP: result = b;
      YL2_AMO_ADD:  result = a + b;
      YL2_AMO_AND:  result = a & b;
      YL2_AMO_OR:   result = a | b;
      YL2_AMO_XOR:  result = a ^ b;
      YL2_AMO_MIN:  result = a_less ? a : b;
      YL2_AMO_MAX:  result = a_less ? b : a;
      YL2_AMO_MINU: result = a_less ? a : b;
      YL2_AMO_MAXU: result = a_less ? b : a;
      default:      result = a;
    endcase
  end

  // merge back
  wire [LANE_W-1:0] new_lane = amo_size ? result :
      upper_half ? {result[HALF_W-1:0], old_lane[HALF_W-1:0]} :
      {old_lane[LANE_W-1:HALF_W], result[HALF_W-1:0]};

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : gen_lane
      assign new_beat[lane*LANE_W+:LANE_W] = (lane_index == lane) ? new_lane : old_beat[lane*LANE_W+:LANE_W];
    end
  endgenerate

endmodule
