module yl2_fifo_sva #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic push;
  logic pop;
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // flags follow the count
  count_bound :
  assert property (int'(count) <= DEPTH);
  ready_when_not_full :
  assert property (in_ready == (int'(count) < DEPTH));
  valid_when_not_empty :
  assert property (out_valid == (count != 0));

  no_push_when_full :
  assert property (int'(count) == DEPTH |-> !push);
  no_pop_when_empty :
  assert property (count == 0 |-> !pop);

  // count after a cycle of transfers
  logic [$clog2(DEPTH+1)-1:0] count_q;
  logic push_q;
  logic pop_q;

  always_ff @(posedge clk) begin
    count_q <= count;
    push_q  <= push;
    pop_q   <= pop;
  end

  count_tracks_transfers :
  assert property (running |-> int'(count) == int'(count_q) + int'(push_q) - int'(pop_q));

  // output held until taken
  out_stable_until_taken :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  push_seen_next_cycle :
  assert property (push |=> out_valid);

endmodule

bind yl2_fifo yl2_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_sva (.*);
