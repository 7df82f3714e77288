module yl2_cport_rec #(
    parameter DEPTH  = 4,
    parameter LINE_W = 42
) (
    input               clk,
    input               rst_n,
    input               push,
    input               push_live,
    input  [LINE_W-1:0] push_line,
    input               pop,
    input  [LINE_W-1:0] probe_line,
    output              probe_hit
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;

  reg  [LINE_W-1:0] line_q    [0:DEPTH-1];
  reg  [ DEPTH-1:0] live_q;
  reg  [ PTR_W-1:0] write_ptr;
  reg  [ PTR_W-1:0] read_ptr;
  wire [ DEPTH-1:0] match;

  // slots follow the grant buffer in order, only live ones are compared
  always @(posedge clk) begin
    if (push) line_q[write_ptr] <= push_line;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q    <= {DEPTH{1'b0}};
      write_ptr <= {PTR_W{1'b0}};
      read_ptr  <= {PTR_W{1'b0}};
    end else begin
      if (pop) begin
        live_q[read_ptr] <= 1'b0;
        read_ptr         <= (read_ptr == LAST_PTR) ? {PTR_W{1'b0}} : read_ptr + PTR_ONE;
      end
      if (push) begin
        live_q[write_ptr] <= push_live;
        write_ptr         <= (write_ptr == LAST_PTR) ? {PTR_W{1'b0}} : write_ptr + PTR_ONE;
      end
    end
  end

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : gen_match
      assign match[i] = live_q[i] && (line_q[i] == probe_line);
    end
  endgenerate

  assign probe_hit = |match;

endmodule
