module yl2_iop_beat (
    addr,
    size,
    burst,
    len,
    next_addr,
    lanes
);

  localparam OFFSET_W = 12;
  localparam [1:0] BURST_FIXED = 2'b00;
  localparam [1:0] BURST_WRAP = 2'b10;

  input [OFFSET_W-1:0] addr;
  input [2:0] size;
  input [1:0] burst;
  input [7:0] len;
  output reg [OFFSET_W-1:0] next_addr;
  output [31:0] lanes;

  wire [OFFSET_W-1:0] size_bytes = {{OFFSET_W - 1{1'b0}}, 1'b1} << size;
  wire [OFFSET_W-1:0] size_low = ~({OFFSET_W{1'b1}} << size);
  wire [OFFSET_W-1:0] aligned = addr & ~size_low;
  wire [OFFSET_W-1:0] step = aligned + size_bytes;
  wire [OFFSET_W-1:0] wrap_low = ({4'd0, len} << size) | size_low;

  always @(*) begin
    case (burst)
      BURST_FIXED: next_addr = addr;
      BURST_WRAP:  next_addr = (addr & ~wrap_low) | (step & wrap_low);
      default:     next_addr = step;
    endcase
  end

  // bytes from the address up to the end of the size-aligned container
  wire [31:0] from_start = {32{1'b1}} << addr[4:0];
  wire [31:0] size_lanes = ~({32{1'b1}} << size_bytes[5:0]);

  assign lanes = from_start & (size_lanes << aligned[4:0]);

endmodule
