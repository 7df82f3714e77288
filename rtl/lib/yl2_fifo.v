module yl2_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input                        clk,
    input                        rst_n,
    input                        in_valid,
    output                       in_ready,
    input  [          WIDTH-1:0] in_data,
    output                       out_valid,
    input                        out_ready,
    output [          WIDTH-1:0] out_data,
    output [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] ALMOST_FULL = LAST[COUNT_W-1:0];

  reg  [  WIDTH-1:0] storage                       [0:DEPTH-1];
  reg  [  PTR_W-1:0] read_ptr;
  reg  [  PTR_W-1:0] write_ptr;
  reg  [COUNT_W-1:0] count_q;
  reg                nonempty_q;
  reg                full_q;

  wire               push = in_valid && !full_q;
  wire               pop = nonempty_q && out_ready;

  // storage
  always @(posedge clk) begin
    if (push) storage[write_ptr] <= in_data;
  end

  // pointers and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr   <= {PTR_W{1'b0}};
      write_ptr  <= {PTR_W{1'b0}};
      count_q    <= {COUNT_W{1'b0}};
      nonempty_q <= 1'b0;
      full_q     <= 1'b0;
    end else begin
      if (push) write_ptr <= (write_ptr == LAST_PTR) ? {PTR_W{1'b0}} : write_ptr + PTR_ONE;
      if (pop) read_ptr <= (read_ptr == LAST_PTR) ? {PTR_W{1'b0}} : read_ptr + PTR_ONE;
      if (push != pop) begin
        count_q    <= push ? count_q + COUNT_ONE : count_q - COUNT_ONE;
        nonempty_q <= push || (count_q != COUNT_ONE);
        full_q     <= push && (count_q == ALMOST_FULL);
      end
    end
  end

  assign in_ready  = !full_q;
  assign out_valid = nonempty_q;
  assign out_data  = storage[read_ptr];
  assign count     = count_q;

endmodule
