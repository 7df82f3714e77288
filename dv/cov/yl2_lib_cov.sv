module yl2_fifo_cov #(
    parameter DEPTH = 4
) (
    input clk,
    input rst_n,
    input in_valid,
    input in_ready,
    input out_valid
);

  // reached only after the first push, so the reset value does not count as empty
  logic pushed;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pushed <= 1'b0;
    else if (in_valid && in_ready) pushed <= 1'b1;
  end

  fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) !in_ready);
  fifo_push_refused :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);
  fifo_empty_again :
  cover property (@(posedge clk) disable iff (!rst_n) pushed && !out_valid);

endmodule

module yl2_credit_cov #(
    parameter MAX = 4
) (
    input clk,
    input rst_n,
    input take,
    input avail,
    input [$clog2(MAX+1)-1:0] count
);

  logic taken;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken <= 1'b0;
    else if (take) taken <= 1'b1;
  end

  credit_pool_empty :
  cover property (@(posedge clk) disable iff (!rst_n) !avail);
  credit_pool_refilled :
  cover property (@(posedge clk) disable iff (!rst_n) taken && count == MAX[$clog2(MAX+1)-1:0]);
endmodule

bind yl2_fifo yl2_fifo_cov #(.DEPTH(DEPTH)) u_fifo_cov (.*);
bind yl2_credit yl2_credit_cov #(.MAX(MAX)) u_credit_cov (.*);
