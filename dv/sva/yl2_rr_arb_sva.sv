module yl2_rr_arb_sva #(
    parameter int N = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [                      N-1:0] req,
    input logic                               advance,
    input logic [                      N-1:0] grant,
    input logic                               grant_valid,
    input logic [(N > 1 ? $clog2(N) : 1)-1:0] grant_idx,
    input logic [                      N-1:0] priority_mask
);

  localparam int LIMIT = N - 1;
  localparam int COUNT_W = $clog2(N + 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  grant_one_hot :
  assert property ($onehot0(grant));
  grant_only_to_requester :
  assert property ((grant & ~req) == '0);
  grant_valid_when_requested :
  assert property (grant_valid == (req != '0));
  grant_when_valid :
  assert property (grant_valid |-> grant != '0);
  index_matches_grant :
  assert property (grant_valid |-> grant[grant_idx]);

  // The mask holds every bit at and above the pointer. A clear mask stands for pointer 0,
  // because the arbiter then falls back to the lowest request.
  int pointer;
  always_comb pointer = N - $countones(priority_mask);

  mask_is_suffix :
  assert property (((priority_mask << 1) & ~priority_mask) == '0);

  // grants to others while a requester keeps asking
  for (genvar r = 0; r < N; r++) begin : gen_requester
    logic [COUNT_W-1:0] passed_q;
    int ahead;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) passed_q <= '0;
      else if (!req[r] || (advance && grant[r])) passed_q <= '0;
      else if (advance) passed_q <= passed_q + 1'b1;
    end

    always_comb ahead = priority_mask[r] ? r - pointer : N - pointer + r;

    passes_and_distance :
    assert property (req[r] |-> int'(passed_q) + ahead <= LIMIT);
    passed_within_limit :
    assert property (int'(passed_q) <= LIMIT);
  end

endmodule

bind yl2_rr_arb yl2_rr_arb_sva #(.N(N)) u_rr_arb_sva (.*);
