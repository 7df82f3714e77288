module yl2_rr_arb #(
    parameter N = 4
) (
    input                                    clk,
    input                                    rst_n,
    input      [                      N-1:0] req,
    input                                    advance,
    output     [                      N-1:0] grant,
    output                                   grant_valid,
    output reg [(N > 1 ? $clog2(N) : 1)-1:0] grant_idx
);

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam [N-1:0] ONE = 1;

  // bits set for requesters at or after the pointer
  reg  [N-1:0] priority_mask;

  wire [N-1:0] masked_req = req & priority_mask;
  wire [N-1:0] candidates = (|masked_req) ? masked_req : req;

  assign grant       = candidates & (~candidates + ONE);
  assign grant_valid = |req;

  integer i;
  always @(*) begin
    grant_idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) grant_idx = grant_idx | i[IDX_W-1:0];
    end
  end

  // move past the winner once its grant is used
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= {N{1'b1}};
    end else if (advance && grant_valid) begin
      priority_mask <= ~(grant | (grant - ONE));
    end
  end

endmodule
