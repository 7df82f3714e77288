module yl2_ram_sp #(
    parameter WIDTH = 39,
    parameter DEPTH = 2048
) (
    input                      clk,
    input                      rst_n,
    input                      en,
    input                      we,
    input  [$clog2(DEPTH)-1:0] addr,
    input  [        WIDTH-1:0] wdata,
    output [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  // only the macro branch has control flops
  /* verilator lint_off UNUSEDSIGNAL */
  wire reset_unused = rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
`ifdef YL2_SYNTH
  localparam FLOP_BITS_MAX = 4096;
  localparam USE_MACRO = (WIDTH * DEPTH > FLOP_BITS_MAX);
`else
  localparam USE_MACRO = 0;
`endif

  // Testbenches reach the array as <instance>.mem. With macros it shrinks to
  // one unused row, and the contents live in the tiles.
  localparam MEM_ROWS = USE_MACRO ? 1 : DEPTH;
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  reg [WIDTH-1:0] mem[0:MEM_ROWS-1]  /* verilator public */;
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (!USE_MACRO) begin : g_array
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en && we) mem[addr] <= wdata;
        if (en && !we) rdata_q <= mem[addr];
      end

      assign rdata = rdata_q;

    end else begin : g_macro
      localparam TILE_W = 39;
      localparam TILE_A = 11;
      localparam TILE_D = 2048;
      localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
      localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
      localparam SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * TILE_W - WIDTH;

      wire [          TILE_A-1:0] tile_addr;
      wire [           SEL_W-1:0] row_sel;
      wire [     COLS*TILE_W-1:0] write_word;
      wire [ROWS*COLS*TILE_W-1:0] tile_rdata;

      // address split
      if (ADDR_W > TILE_A) begin : g_deep
        assign tile_addr = addr[TILE_A-1:0];
        assign row_sel   = addr[ADDR_W-1:TILE_A];
      end else begin : g_shallow
        if (ADDR_W < TILE_A) begin : g_pad
          assign tile_addr = {{TILE_A - ADDR_W{1'b0}}, addr};
        end else begin : g_exact
          assign tile_addr = addr;
        end
        assign row_sel = {SEL_W{1'b0}};
      end

      if (PAD_W > 0) begin : g_wpad
        assign write_word = {{PAD_W{1'b0}}, wdata};
      end else begin : g_wexact
        assign write_word = wdata;
      end

      // tiles
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeram7_2048x39 u_tile (
              .clk    (clk),
              .ce_in  (en && (row_sel == row)),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (write_word[col*TILE_W+:TILE_W]),
              .rd_out (tile_rdata[(row*COLS+col)*TILE_W+:TILE_W])
          );
        end
      end

      // The macro output is only trusted in the cycle after a read, so the
      // wrapper keeps its own copy for the hold.
      reg                    read_q;
      reg  [      SEL_W-1:0] sel_q;
      reg  [      WIDTH-1:0] hold_q;

      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLS*TILE_W-1:0] selected = tile_rdata[sel_q*COLS*TILE_W+:COLS*TILE_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [      WIDTH-1:0] rdata_now = read_q ? selected[WIDTH-1:0] : hold_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_q <= 1'b0;
          sel_q  <= {SEL_W{1'b0}};
        end else begin
          read_q <= en && !we;
          if (en && !we) sel_q <= row_sel;
        end
      end

      always @(posedge clk) begin
        hold_q <= rdata_now;
      end

      assign rdata = rdata_now;
    end
  endgenerate

endmodule
