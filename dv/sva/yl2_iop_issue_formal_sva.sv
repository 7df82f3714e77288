module yl2_iop_issue_formal_sva (
    input logic clk,
    input logic rst_n,
    input logic io_req_valid,
    input logic xb_req_ready,
    input logic [1:0] io_req_bank,
    input logic io_req_last,
    input logic [3:0] xb_req_credit
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic second_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) second_q <= 1'b0;
    else if (io_req_valid && xb_req_ready) second_q <= !io_req_last;
  end

  // credits held per bank plus the first beats sent and not yet credited back
  for (genvar b = 0; b < 4; b++) begin : gen_bank
    logic [3:0] outstanding_q;
    logic send;

    assign send = io_req_valid && xb_req_ready && !second_q && io_req_bank == 2'(b);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) outstanding_q <= '0;
      else outstanding_q <= outstanding_q + 4'(send) - 4'(xb_req_credit[b]);
    end

    io_credits_counted :
    assert property (4'(gen_credit[b].u_req_credit.count_q) + outstanding_q == 4'd4);
  end

endmodule

bind yl2_iop_issue yl2_iop_issue_formal_sva u_iop_issue_formal_sva (.*);
