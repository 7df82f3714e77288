module yl2_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 128
) (
    input                      clk,
    input                      rst_n,
    input                      ren,
    input  [$clog2(DEPTH)-1:0] raddr,
    output [        WIDTH-1:0] rdata,
    input                      wen,
    input  [$clog2(DEPTH)-1:0] waddr,
    input  [        WIDTH-1:0] wdata,
    input  [        WIDTH-1:0] wmask
);

  localparam ADDR_W = $clog2(DEPTH);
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

  wire [WIDTH-1:0] array_rdata;

  // write-first bypass
  reg [WIDTH-1:0] bypass_mask_q;
  reg [WIDTH-1:0] bypass_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bypass_mask_q <= {WIDTH{1'b0}};
    else if (ren) bypass_mask_q <= (wen && waddr == raddr) ? wmask : {WIDTH{1'b0}};
  end

  always @(posedge clk) begin
    if (ren) bypass_data_q <= wdata;
  end

  assign rdata = (array_rdata & ~bypass_mask_q) | (bypass_data_q & bypass_mask_q);

  generate
    if (!USE_MACRO) begin : g_array
      reg [WIDTH-1:0] rdata_q;

      integer i;
      always @(posedge clk) begin
        if (wen) begin
          for (i = 0; i < WIDTH; i = i + 1) begin
            if (wmask[i]) mem[waddr][i] <= wdata[i];
          end
        end
        if (ren) rdata_q <= mem[raddr];
      end

      assign array_rdata = rdata_q;

    end else begin : g_macro
      localparam TILE_W = 64;
      localparam TILE_A = 7;
      localparam TILE_D = 128;
      localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
      localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
      localparam SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * TILE_W - WIDTH;

      wire [          TILE_A-1:0] tile_raddr;
      wire [          TILE_A-1:0] tile_waddr;
      wire [           SEL_W-1:0] read_row;
      wire [           SEL_W-1:0] write_row;
      wire [     COLS*TILE_W-1:0] write_word;
      wire [     COLS*TILE_W-1:0] write_mask;
      wire [ROWS*COLS*TILE_W-1:0] tile_rdata;

      // address split
      if (ADDR_W > TILE_A) begin : g_deep
        assign tile_raddr = raddr[TILE_A-1:0];
        assign tile_waddr = waddr[TILE_A-1:0];
        assign read_row   = raddr[ADDR_W-1:TILE_A];
        assign write_row  = waddr[ADDR_W-1:TILE_A];
      end else begin : g_shallow
        if (ADDR_W < TILE_A) begin : g_pad
          assign tile_raddr = {{TILE_A - ADDR_W{1'b0}}, raddr};
          assign tile_waddr = {{TILE_A - ADDR_W{1'b0}}, waddr};
        end else begin : g_exact
          assign tile_raddr = raddr;
          assign tile_waddr = waddr;
        end
        assign read_row  = {SEL_W{1'b0}};
        assign write_row = {SEL_W{1'b0}};
      end

      if (PAD_W > 0) begin : g_wpad
        assign write_word = {{PAD_W{1'b0}}, wdata};
        assign write_mask = {{PAD_W{1'b0}}, wmask};
      end else begin : g_wexact
        assign write_word = wdata;
        assign write_mask = wmask;
      end

      // tiles
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (ren && (read_row == row)),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata[(row*COLS+col)*TILE_W+:TILE_W]),
              .wen_in   (wen && (write_row == row)),
              .waddr_in (tile_waddr),
              .wdata_in (write_word[col*TILE_W+:TILE_W]),
              .wmask_in (write_mask[col*TILE_W+:TILE_W])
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

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_q <= 1'b0;
          sel_q  <= {SEL_W{1'b0}};
        end else begin
          read_q <= ren;
          if (ren) sel_q <= read_row;
        end
      end

      always @(posedge clk) begin
        hold_q <= array_rdata;
      end

      assign array_rdata = read_q ? selected[WIDTH-1:0] : hold_q;
    end
  endgenerate

endmodule
