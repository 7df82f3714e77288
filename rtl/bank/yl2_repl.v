module yl2_repl #(
    parameter PART_EN = 1
) (
    input  [15:0] tp_rp_valid,
    input  [15:0] tp_rp_held,
    input  [31:0] tp_rp_rrpv,
    input  [15:0] tp_rp_in_service,
    input  [15:0] tp_rp_reserved,
    input  [15:0] tp_rp_class_mask,
    output        rp_victim_found,
    output [ 3:0] rp_victim_way,
    output        rp_victim_invalid,
    output [15:0] rp_age_mask,
    output [31:0] rp_age_rrpv
);

  // the shared constants are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  `include "yl2_tagpipe_func.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WAYS = YL2_WAYS;

  // allowed ways
  wire [WAYS-1:0] class_ways;
  generate
    if (PART_EN != 0) begin : g_part
      assign class_ways = (tp_rp_class_mask == 16'd0) ? {WAYS{1'b1}} : tp_rp_class_mask;
    end else begin : g_no_part
      assign class_ways = {WAYS{1'b1}};
      wire unused_class = |tp_rp_class_mask;
    end
  endgenerate

  wire [WAYS-1:0] class_in_service = class_ways & tp_rp_in_service;
  wire [WAYS-1:0] base_ways = (class_in_service == 16'd0) ? tp_rp_in_service : class_in_service;
  wire [WAYS-1:0] allowed = base_ways & ~tp_rp_reserved;

  // candidate groups in order of preference
  wire [WAYS-1:0] invalid_ways = allowed & ~tp_rp_valid;
  wire [WAYS-1:0] clean_ways = allowed & tp_rp_valid & ~tp_rp_held;
  wire [WAYS-1:0] held_ways = allowed & tp_rp_valid & tp_rp_held;
  wire [WAYS-1:0] ranked_ways = (clean_ways != 16'd0) ? clean_ways : held_ways;

  // oldest RRPV in the ranked group
  reg [WAYS-1:0] rrpv_is[0:3];
  integer way;
  integer level;
  always @(*) begin
    for (level = 0; level < 4; level = level + 1) begin
      for (way = 0; way < WAYS; way = way + 1) begin
        rrpv_is[level][way] = (tp_rp_rrpv[2*way+:2] == level[1:0]);
      end
    end
  end

  wire [1:0] oldest = (|(ranked_ways & rrpv_is[3])) ? 2'd3 :
                      (|(ranked_ways & rrpv_is[2])) ? 2'd2 :
                      (|(ranked_ways & rrpv_is[1])) ? 2'd1 : 2'd0;
  wire [WAYS-1:0] oldest_ways = ranked_ways & rrpv_is[oldest];

  wire [WAYS-1:0] victim_onehot = (invalid_ways != 16'd0) ? lowest_set(
      invalid_ways
  ) : lowest_set(
      oldest_ways
  );

  assign rp_victim_found   = (allowed != 16'd0);
  assign rp_victim_way     = onehot_way(victim_onehot);
  assign rp_victim_invalid = (invalid_ways != 16'd0);

  // aging of the set
  wire [1:0] distance = YL2_RRPV_MAX - oldest;
  wire       aging = rp_victim_found && !rp_victim_invalid && (distance != 2'd0);

  genvar age_way;
  generate
    for (age_way = 0; age_way < WAYS; age_way = age_way + 1) begin : g_age
      wire [1:0] current = tp_rp_rrpv[2*age_way+:2];
      wire [2:0] sum = {1'b0, current} + {1'b0, distance};
      assign rp_age_rrpv[2*age_way+:2] = sum[2] ? YL2_RRPV_MAX : sum[1:0];
      assign rp_age_mask[age_way] = aging && tp_rp_valid[age_way] && tp_rp_in_service[age_way] &&
          (current != YL2_RRPV_MAX);
    end
  endgenerate

endmodule
