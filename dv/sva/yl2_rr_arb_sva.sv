module yl2_rr_arb_sva #(
    parameter int N = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [                      N-1:0] req,
    input logic [                      N-1:0] grant,
    input logic                               grant_valid,
    input logic [(N > 1 ? $clog2(N) : 1)-1:0] grant_idx
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); grant_one_hot :
  assert property ($onehot0(grant));
  grant_only_to_requester :
  assert property ((grant & ~req) == '0);
  grant_valid_when_requested :
  assert property (grant_valid == (req != '0));
  grant_when_valid :
  assert property (grant_valid |-> grant != '0);
  index_matches_grant :
  assert property (grant_valid |-> grant[grant_idx]);

endmodule

bind yl2_rr_arb yl2_rr_arb_sva #(.N(N)) u_rr_arb_sva (.*);
