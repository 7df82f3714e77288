module yl2_xbar_lane #(
    parameter SRCS  = 9,
    parameter BANKS = 4,
    parameter WIDTH = 8
) (
    input clk,
    input rst_n,

    // sources
    input  [      SRCS-1:0] src_valid,
    output [      SRCS-1:0] src_ready,
    input  [    2*SRCS-1:0] src_bank,
    input  [SRCS*WIDTH-1:0] src_payload,
    input  [      SRCS-1:0] src_last,

    // banks
    output [      BANKS-1:0] bank_valid,
    output [BANKS*WIDTH-1:0] bank_payload,
    output [      BANKS-1:0] bank_last
);

  wire [BANKS*SRCS-1:0] select_flat;

  genvar b;
  genvar s;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : gen_bank
      localparam [1:0] BANK_ID = b;

      wire    [ SRCS-1:0] request;
      wire    [ SRCS-1:0] arb_grant;
      wire    [ SRCS-1:0] select;
      wire                transfer;
      wire                select_last;
      reg     [WIDTH-1:0] select_payload;
      integer             i;

      reg                 lock_q;
      reg     [ SRCS-1:0] lock_select_q;
      reg                 valid_q;
      reg     [WIDTH-1:0] payload_q;
      reg                 last_q;

      for (s = 0; s < SRCS; s = s + 1) begin : gen_request
        assign request[s] = src_valid[s] && (src_bank[2*s+:2] == BANK_ID);
      end

      yl2_rr_arb #(
          .N(SRCS)
      ) u_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (request),
          .advance    (transfer && !lock_q),
          .grant      (arb_grant),
          .grant_valid(),
          .grant_idx  ()
      );

      // the second beat of a message goes only to the source of the first
      assign select      = lock_q ? (lock_select_q & request) : arb_grant;
      assign transfer    = |select;
      assign select_last = |(select & src_last);

      always @(*) begin
        select_payload = {WIDTH{1'b0}};
        for (i = 0; i < SRCS; i = i + 1) begin
          select_payload = select_payload | ({WIDTH{select[i]}} & src_payload[i*WIDTH+:WIDTH]);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lock_q        <= 1'b0;
          lock_select_q <= {SRCS{1'b0}};
          valid_q       <= 1'b0;
        end else begin
          valid_q <= transfer;
          if (transfer) begin
            lock_q <= !select_last;
            if (!lock_q) lock_select_q <= select;
          end
        end
      end

      // output stage
      always @(posedge clk) begin
        if (transfer) begin
          payload_q <= select_payload;
          last_q    <= select_last;
        end
      end

      assign bank_valid[b]                = valid_q;
      assign bank_payload[b*WIDTH+:WIDTH] = payload_q;
      assign bank_last[b]                 = last_q;
      assign select_flat[b*SRCS+:SRCS]    = select;
    end

    for (s = 0; s < SRCS; s = s + 1) begin : gen_ready
      wire [BANKS-1:0] won;
      for (b = 0; b < BANKS; b = b + 1) begin : gen_won
        assign won[b] = select_flat[b*SRCS+s];
      end
      assign src_ready[s] = |won;
    end
  endgenerate

endmodule
