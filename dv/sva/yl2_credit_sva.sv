module yl2_credit_sva #(
    parameter int MAX = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     take,
    input logic                     give,
    input logic                     avail,
    input logic [$clog2(MAX+1)-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); never_take_at_zero :
  assert property (take |-> count != 0);
  never_exceed_max :
  assert property (give && !take |-> int'(count) < MAX);
  count_bound :
  assert property (int'(count) <= MAX);
  avail_matches_count :
  assert property (avail == (count != 0));

endmodule

bind yl2_credit yl2_credit_sva #(.MAX(MAX)) u_credit_sva (.*);
