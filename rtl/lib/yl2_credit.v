module yl2_credit #(
    parameter MAX = 4
) (
    input                      clk,
    input                      rst_n,
    input                      take,
    input                      give,
    output                     avail,
    output [$clog2(MAX+1)-1:0] count
);

  localparam COUNT_W = $clog2(MAX + 1);
  localparam integer MAX_COUNT = MAX;
  localparam [COUNT_W-1:0] FULL_COUNT = MAX_COUNT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  reg [COUNT_W-1:0] count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= FULL_COUNT;
    end else if (take && !give) begin
      count_q <= count_q - COUNT_ONE;
    end else if (give && !take) begin
      count_q <= count_q + COUNT_ONE;
    end
  end

  assign avail = (count_q != {COUNT_W{1'b0}});
  assign count = count_q;

endmodule
