module yl2_iop_check (
    addr,
    size,
    burst,
    len,
    illegal
);

  localparam [1:0] BURST_INCR = 2'b01;
  localparam [1:0] BURST_WRAP = 2'b10;
  localparam [1:0] BURST_RESERVED = 2'b11;
  localparam [2:0] SIZE_MAX = 3'd5;
  localparam [14:0] PAGE_END = 15'd4096;

  input [11:0] addr;
  input [2:0] size;
  input [1:0] burst;
  input [7:0] len;
  output illegal;

  wire [11:0] size_low = ~({12{1'b1}} << size);
  wire [14:0] start = {3'd0, addr & ~size_low};
  wire [14:0] total = {6'd0, len + 9'd1} << size;
  wire crosses_page = (start + total) > PAGE_END;
  wire wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
  wire aligned = (addr & size_low) == 12'd0;

  assign illegal = (size > SIZE_MAX) || (burst == BURST_RESERVED) ||
      ((burst == BURST_INCR) && crosses_page) ||
      ((burst == BURST_WRAP) && !(wrap_len_ok && aligned));

endmodule
