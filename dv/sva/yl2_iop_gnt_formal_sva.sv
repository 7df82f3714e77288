module yl2_iop_gnt_formal_sva (
    input logic clk,
    input logic rst_n,
    input logic [3:0] xb_gntd_valid,
    input logic [4*53-1:0] xb_gntd_hdr,
    input logic [4*256-1:0] xb_gntd_data,
    input logic [3:0] xb_gntd_poison,
    input logic [3:0] xb_gntd_last,
    input logic [3:0] xb_gntn_valid,
    input logic [4*53-1:0] xb_gntn_hdr,
    input logic [3:0] io_gntd_credit,
    input logic [3:0] io_gntn_credit,
    input logic [3:0] gntd_pop,
    input logic [3:0] gntn_pop,
    input logic gntd_mid_q,
    input logic [3:0] gntd_lock_q,
    input logic gd_valid,
    input logic [41:0] gd_line,
    input logic [255:0] gd_data,
    input logic gd_poison,
    input logic gd_error,
    input logic gd_beat,
    input logic gd_last,
    input logic gn_valid,
    input logic [41:0] gn_line,
    input logic gn_error
);

  localparam int BANKS = 4;
  localparam int HDR_W = 53;
  localparam int ERROR_BIT = 48;
  localparam int GNTD_DEPTH = 8;
  localparam int GNTN_DEPTH = 4;
  localparam int CREDITS = 4;

  // a beat as the merged stream shows it: line, error, data, poison, last
  localparam int BEAT_W = 42 + 1 + 256 + 1 + 1;
  localparam int MESSAGE_W = 42 + 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the bank popped in the cycle before a beat or message appears on the merged stream
  logic [BANKS-1:0] gntd_from_q;
  logic [BANKS-1:0] gntn_from_q;
  logic gd_mid_q;
  logic [BANKS-1:0] gd_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gntd_from_q <= '0;
      gntn_from_q <= '0;
      gd_mid_q    <= 1'b0;
      gd_bank_q   <= '0;
    end else begin
      gntd_from_q <= gntd_pop;
      gntn_from_q <= gntn_pop;
      if (gd_valid) begin
        gd_mid_q  <= !gd_last;
        gd_bank_q <= gntd_from_q;
      end
    end
  end

  // the second beat of a message follows its first with no other beat between them
  gntd_beats_together :
  assert property (gd_valid |-> (gd_mid_q ? gd_beat && gd_last && gntd_from_q == gd_bank_q :
                                            !gd_beat && !gd_last));
  merge_from_one_bank :
  assert property ($onehot0(gntd_pop) && $onehot0(gntn_pop));

  // the merge is locked on a bank exactly while that bank is between the beats of a message
  logic [BANKS-1:0] popped_mid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) popped_mid_q <= '0;
    else popped_mid_q <= popped_mid_q ^ gntd_pop;
  end

  merge_locked_mid_message :
  assert property ($onehot0(popped_mid_q) && gntd_mid_q == (popped_mid_q != '0) &&
                   (!gntd_mid_q || gntd_lock_q == popped_mid_q));

  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    // beats and messages of the bank in arrival order
    logic [BEAT_W-1:0] gntd_queue_q[GNTD_DEPTH];
    logic [MESSAGE_W-1:0] gntn_queue_q[GNTN_DEPTH];
    logic [3:0] gntd_count_q;
    logic [2:0] gntn_count_q;
    logic [2:0] gntd_messages_q;
    logic [2:0] gntn_messages_q;
    logic [BEAT_W-1:0] gntd_arrival;
    logic [MESSAGE_W-1:0] gntn_arrival;
    logic gntd_out;
    logic gntn_out;
    logic [3:0] gntd_kept;
    logic [2:0] gntn_kept;

    assign gntd_arrival = {
      xb_gntd_hdr[b*HDR_W+:42],
      xb_gntd_hdr[b*HDR_W+ERROR_BIT],
      xb_gntd_data[b*256+:256],
      xb_gntd_poison[b],
      xb_gntd_last[b]
    };
    assign gntn_arrival = {xb_gntn_hdr[b*HDR_W+:42], xb_gntn_hdr[b*HDR_W+ERROR_BIT]};
    assign gntd_out = gd_valid && gntd_from_q[b];
    assign gntn_out = gn_valid && gntn_from_q[b];
    assign gntd_kept = gntd_count_q - 4'(gntd_out);
    assign gntn_kept = gntn_count_q - 3'(gntn_out);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gntd_count_q <= '0;
        gntn_count_q <= '0;
        gntd_messages_q <= '0;
        gntn_messages_q <= '0;
      end else begin
        gntd_count_q <= gntd_kept + 4'(xb_gntd_valid[b]);
        gntn_count_q <= gntn_kept + 3'(xb_gntn_valid[b]);
        gntd_messages_q <= gntd_messages_q + 3'(xb_gntd_valid[b] && !xb_gntd_last[b]) -
            3'(io_gntd_credit[b]);
        gntn_messages_q <= gntn_messages_q + 3'(xb_gntn_valid[b]) - 3'(io_gntn_credit[b]);
      end
    end

    always_ff @(posedge clk) begin
      for (int k = 0; k < GNTD_DEPTH - 1; k++) begin
        if (gntd_out) gntd_queue_q[k] <= gntd_queue_q[k+1];
      end
      if (xb_gntd_valid[b] && gntd_kept < 4'(GNTD_DEPTH)) gntd_queue_q[gntd_kept[2:0]] <= gntd_arrival;
      for (int k = 0; k < GNTN_DEPTH - 1; k++) begin
        if (gntn_out) gntn_queue_q[k] <= gntn_queue_q[k+1];
      end
      if (xb_gntn_valid[b] && gntn_kept < 3'(GNTN_DEPTH)) gntn_queue_q[gntn_kept[1:0]] <= gntn_arrival;
    end

    // every beat and message leaves in the order it came, unchanged, exactly once
    gntd_in_bank_order :
    assert property (gntd_out |-> gntd_count_q != '0 &&
                     {gd_line, gd_error, gd_data, gd_poison, gd_last} == gntd_queue_q[0]);
    gntn_in_bank_order :
    assert property (gntn_out |-> gntn_count_q != '0 && {gn_line, gn_error} == gntn_queue_q[0]);

    // a beat always finds a place, and a bank never has more than its credits in the buffers
    gntd_beat_never_refused :
    assert property (xb_gntd_valid[b] |-> gntd_kept < 4'(GNTD_DEPTH));
    gntn_never_refused :
    assert property (xb_gntn_valid[b] |-> gntn_kept < 3'(GNTN_DEPTH));
    credits_kept :
    assert property (gntd_messages_q <= 3'(CREDITS) && gntn_messages_q <= 3'(CREDITS));
    gntd_credit_of_held_message :
    assert property (io_gntd_credit[b] |-> gntd_messages_q != '0);
    gntn_credit_of_held_message :
    assert property (io_gntn_credit[b] |-> gntn_messages_q != '0);
    credit_with_last_beat :
    assert property (io_gntd_credit[b] |=> gd_valid && gd_last && gntd_from_q[b]);
    credit_with_message :
    assert property (io_gntn_credit[b] |=> gn_valid && gntn_from_q[b]);
  end

endmodule

bind yl2_iop_gnt yl2_iop_gnt_formal_sva u_iop_gnt_formal_sva (.*);
