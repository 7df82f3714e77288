module yl2_iop_gnt_formal (
    input clk,
    input rst_n,

    // each bank offers a beat or a message in any cycle in which it may
    input [3:0] gntd_offer,
    input [3:0] gntn_offer
);

  localparam BANKS = 4;
  localparam GNTD_DEPTH = 8;
  localparam GNTN_DEPTH = 4;
  localparam [2:0] CREDITS = 3'd4;
  localparam HDR_W = 53;
  localparam GNTD_W = HDR_W + 256 + 2;
  localparam ERROR_BIT = 48;

  reg first_cycle = 1'b1;
  always @(posedge clk) first_cycle <= 1'b0;
  always @(*) begin
    if (first_cycle) assume (!rst_n);
    else assume (rst_n);
  end

  // Every beat is tagged with its bank in line bits [1:0] and its number in the bank's stream:
  // the message number in line bits [4:2] and in the error bit, the beat in data bit 0, in the
  // poison bit and in last.
  reg [3:0] gntd_sent_q[0:BANKS-1];
  reg [2:0] gntn_sent_q[0:BANKS-1];
  reg [2:0] gntd_credits_q[0:BANKS-1];
  reg [2:0] gntn_credits_q[0:BANKS-1];

  wire [BANKS-1:0] xb_gntd_valid;
  wire [BANKS*HDR_W-1:0] xb_gntd_hdr;
  wire [BANKS*256-1:0] xb_gntd_data;
  wire [BANKS-1:0] xb_gntd_poison;
  wire [BANKS-1:0] xb_gntd_last;
  wire [BANKS-1:0] xb_gntn_valid;
  wire [BANKS*HDR_W-1:0] xb_gntn_hdr;
  wire [BANKS-1:0] io_gntd_credit;
  wire [BANKS-1:0] io_gntn_credit;

  function automatic [HDR_W-1:0] tag_hdr;
    input [1:0] bank;
    input [2:0] message;
    begin
      tag_hdr = {HDR_W{1'b0}};
      tag_hdr[1:0] = bank;
      tag_hdr[4:2] = message;
      tag_hdr[ERROR_BIT] = message[0];
    end
  endfunction

  // A message of two beats needs a credit for its first beat. Its second beat may follow at
  // any later cycle, and no other message of the bank comes between.
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : gen_bank
      wire gntd_second = gntd_sent_q[b][0];
      assign xb_gntd_valid[b] = gntd_offer[b] && (gntd_second || gntd_credits_q[b] != 3'd0);
      assign xb_gntd_hdr[b*HDR_W+:HDR_W] = tag_hdr(b, gntd_sent_q[b][3:1]);
      assign xb_gntd_data[b*256+:256] = {255'd0, gntd_second};
      assign xb_gntd_poison[b] = gntd_second;
      assign xb_gntd_last[b] = gntd_second;
      assign xb_gntn_valid[b] = gntn_offer[b] && gntn_credits_q[b] != 3'd0;
      assign xb_gntn_hdr[b*HDR_W+:HDR_W] = tag_hdr(b, gntn_sent_q[b]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gntd_sent_q[b] <= 4'd0;
          gntn_sent_q[b] <= 3'd0;
          gntd_credits_q[b] <= CREDITS;
          gntn_credits_q[b] <= CREDITS;
        end else begin
          if (xb_gntd_valid[b]) gntd_sent_q[b] <= gntd_sent_q[b] + 4'd1;
          if (xb_gntn_valid[b]) gntn_sent_q[b] <= gntn_sent_q[b] + 3'd1;
          gntd_credits_q[b] <= gntd_credits_q[b] - {2'd0, xb_gntd_valid[b] && !gntd_second} +
              {2'd0, io_gntd_credit[b]};
          gntn_credits_q[b] <= gntn_credits_q[b] - {2'd0, xb_gntn_valid[b]} + {2'd0, io_gntn_credit[b]};
        end
      end
    end
  endgenerate

  wire gd_valid;
  wire [41:0] gd_line;
  wire [255:0] gd_data;
  wire gd_poison;
  wire gd_error;
  wire gd_beat;
  wire gd_last;
  wire gn_valid;
  wire [41:0] gn_line;
  wire gn_error;

  yl2_iop_gnt u_gnt (
      .clk           (clk),
      .rst_n         (rst_n),
      .xb_gntd_valid (xb_gntd_valid),
      .xb_gntd_hdr   (xb_gntd_hdr),
      .xb_gntd_data  (xb_gntd_data),
      .xb_gntd_poison(xb_gntd_poison),
      .xb_gntd_last  (xb_gntd_last),
      .xb_gntn_valid (xb_gntn_valid),
      .xb_gntn_hdr   (xb_gntn_hdr),
      .io_gntd_credit(io_gntd_credit),
      .io_gntn_credit(io_gntn_credit),
      .gd_valid      (gd_valid),
      .gd_line       (gd_line),
      .gd_data       (gd_data),
      .gd_poison     (gd_poison),
      .gd_error      (gd_error),
      .gd_beat       (gd_beat),
      .gd_last       (gd_last),
      .gn_valid      (gn_valid),
      .gn_line       (gn_line),
      .gn_error      (gn_error)
  );

  // beats and messages seen on the merged streams, per bank
  reg [3:0] gntd_seen_q[0:BANKS-1];
  reg [2:0] gntn_seen_q[0:BANKS-1];
  reg gd_mid_q;
  reg [1:0] gd_bank_q;
  wire [1:0] gd_bank = gd_line[1:0];
  wire [1:0] gn_bank = gn_line[1:0];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < BANKS; i = i + 1) begin
        gntd_seen_q[i] <= 4'd0;
        gntn_seen_q[i] <= 3'd0;
      end
      gd_mid_q  <= 1'b0;
      gd_bank_q <= 2'd0;
    end else begin
      if (gd_valid) begin
        gntd_seen_q[gd_bank] <= gntd_seen_q[gd_bank] + 4'd1;
        gd_mid_q <= !gd_last;
        gd_bank_q <= gd_bank;
      end
      if (gn_valid) gntn_seen_q[gn_bank] <= gntn_seen_q[gn_bank] + 3'd1;
    end
  end

  // A beat on the merged stream is the next beat of its bank, and the second beat of a message
  // follows its first with no other beat between them.
  wire [3:0] gd_expected = gntd_seen_q[gd_bank];
  wire gd_in_order = gd_line[41:5] == 37'd0 && gd_line[4:2] == gd_expected[3:1] &&
      gd_error == gd_expected[1] && gd_beat == gd_expected[0] && gd_last == gd_expected[0] &&
      gd_data == {255'd0, gd_expected[0]} && gd_poison == gd_expected[0] &&
      gntd_sent_q[gd_bank] != gd_expected;
  wire gd_together = gd_mid_q ? gd_bank == gd_bank_q && gd_beat : !gd_beat;
  wire [2:0] gn_expected = gntn_seen_q[gn_bank];
  wire gn_in_order = gn_line[41:5] == 37'd0 && gn_line[4:2] == gn_expected &&
      gn_error == gn_expected[0] && gntn_sent_q[gn_bank] != gn_expected;

  // Credits held by a bank and its messages not yet out of the merged stream add up to four.
  // A message leaves the buffer, returning its credit, a cycle before it is seen on the stream.
  reg credits_differ;
  reg places_differ;
  reg [3:0] gntd_popped;
  reg [2:0] gntn_popped;
  reg [2:0] gntd_messages;
  reg [2:0] gntn_messages;
  reg [3:0] gntd_held;
  reg [2:0] gntn_held;
  reg refused;

  // helper state of the induction
  reg buffers_differ;
  reg [3:0] mid_banks;
  reg [3:0] seen_mid;
  reg [3:0] beat;
  reg [2:0] slot;
  reg [1:0] nslot;
  reg [GNTD_W-1:0] gntd_entry;
  reg [HDR_W-1:0] gntn_entry;
  reg [3:0] gntd_count[0:BANKS-1];
  reg [2:0] gntn_count[0:BANKS-1];
  reg [2:0] gntd_read[0:BANKS-1];
  reg [2:0] gntd_write[0:BANKS-1];
  reg [1:0] gntn_read[0:BANKS-1];
  reg [1:0] gntn_write[0:BANKS-1];
  reg [GNTD_W-1:0] gntd_store[0:BANKS-1][0:GNTD_DEPTH-1];
  reg [HDR_W-1:0] gntn_store[0:BANKS-1][0:GNTN_DEPTH-1];
  reg [BANKS-1:0] gntd_full;
  reg [BANKS-1:0] gntd_nonempty;
  reg [BANKS-1:0] gntn_full;
  reg [BANKS-1:0] gntn_nonempty;
  integer r;
  integer e;

  always @(*) begin
    gntd_count[0] = u_gnt.gen_bank[0].u_gntd_buf.count_q;
    gntd_count[1] = u_gnt.gen_bank[1].u_gntd_buf.count_q;
    gntd_count[2] = u_gnt.gen_bank[2].u_gntd_buf.count_q;
    gntd_count[3] = u_gnt.gen_bank[3].u_gntd_buf.count_q;
    gntn_count[0] = u_gnt.gen_bank[0].u_gntn_buf.count_q;
    gntn_count[1] = u_gnt.gen_bank[1].u_gntn_buf.count_q;
    gntn_count[2] = u_gnt.gen_bank[2].u_gntn_buf.count_q;
    gntn_count[3] = u_gnt.gen_bank[3].u_gntn_buf.count_q;
    gntd_read[0] = u_gnt.gen_bank[0].u_gntd_buf.read_ptr;
    gntd_read[1] = u_gnt.gen_bank[1].u_gntd_buf.read_ptr;
    gntd_read[2] = u_gnt.gen_bank[2].u_gntd_buf.read_ptr;
    gntd_read[3] = u_gnt.gen_bank[3].u_gntd_buf.read_ptr;
    gntd_write[0] = u_gnt.gen_bank[0].u_gntd_buf.write_ptr;
    gntd_write[1] = u_gnt.gen_bank[1].u_gntd_buf.write_ptr;
    gntd_write[2] = u_gnt.gen_bank[2].u_gntd_buf.write_ptr;
    gntd_write[3] = u_gnt.gen_bank[3].u_gntd_buf.write_ptr;
    gntn_read[0] = u_gnt.gen_bank[0].u_gntn_buf.read_ptr;
    gntn_read[1] = u_gnt.gen_bank[1].u_gntn_buf.read_ptr;
    gntn_read[2] = u_gnt.gen_bank[2].u_gntn_buf.read_ptr;
    gntn_read[3] = u_gnt.gen_bank[3].u_gntn_buf.read_ptr;
    gntn_write[0] = u_gnt.gen_bank[0].u_gntn_buf.write_ptr;
    gntn_write[1] = u_gnt.gen_bank[1].u_gntn_buf.write_ptr;
    gntn_write[2] = u_gnt.gen_bank[2].u_gntn_buf.write_ptr;
    gntn_write[3] = u_gnt.gen_bank[3].u_gntn_buf.write_ptr;
    gntd_full = {u_gnt.gen_bank[3].u_gntd_buf.full_q, u_gnt.gen_bank[2].u_gntd_buf.full_q,
                 u_gnt.gen_bank[1].u_gntd_buf.full_q, u_gnt.gen_bank[0].u_gntd_buf.full_q};
    gntd_nonempty = {u_gnt.gen_bank[3].u_gntd_buf.nonempty_q, u_gnt.gen_bank[2].u_gntd_buf.nonempty_q,
                     u_gnt.gen_bank[1].u_gntd_buf.nonempty_q, u_gnt.gen_bank[0].u_gntd_buf.nonempty_q};
    gntn_full = {u_gnt.gen_bank[3].u_gntn_buf.full_q, u_gnt.gen_bank[2].u_gntn_buf.full_q,
                 u_gnt.gen_bank[1].u_gntn_buf.full_q, u_gnt.gen_bank[0].u_gntn_buf.full_q};
    gntn_nonempty = {u_gnt.gen_bank[3].u_gntn_buf.nonempty_q, u_gnt.gen_bank[2].u_gntn_buf.nonempty_q,
                     u_gnt.gen_bank[1].u_gntn_buf.nonempty_q, u_gnt.gen_bank[0].u_gntn_buf.nonempty_q};
    for (e = 0; e < GNTD_DEPTH; e = e + 1) begin
      gntd_store[0][e] = u_gnt.gen_bank[0].u_gntd_buf.storage[e];
      gntd_store[1][e] = u_gnt.gen_bank[1].u_gntd_buf.storage[e];
      gntd_store[2][e] = u_gnt.gen_bank[2].u_gntd_buf.storage[e];
      gntd_store[3][e] = u_gnt.gen_bank[3].u_gntd_buf.storage[e];
    end
    for (e = 0; e < GNTN_DEPTH; e = e + 1) begin
      gntn_store[0][e] = u_gnt.gen_bank[0].u_gntn_buf.storage[e];
      gntn_store[1][e] = u_gnt.gen_bank[1].u_gntn_buf.storage[e];
      gntn_store[2][e] = u_gnt.gen_bank[2].u_gntn_buf.storage[e];
      gntn_store[3][e] = u_gnt.gen_bank[3].u_gntn_buf.storage[e];
    end
  end

  always @(*) begin
    credits_differ = 1'b0;
    places_differ = 1'b0;
    buffers_differ = 1'b0;
    refused = 1'b0;
    mid_banks = 4'd0;
    seen_mid = 4'd0;
    for (i = 0; i < BANKS; i = i + 1) begin
      gntd_popped = gntd_seen_q[i] + {3'd0, gd_valid && gd_bank == i};
      gntn_popped = gntn_seen_q[i] + {2'd0, gn_valid && gn_bank == i};

      // credits
      gntd_messages = gntd_sent_q[i][3:1] + {2'd0, gntd_sent_q[i][0]} - gntd_seen_q[i][3:1] -
          {2'd0, gd_valid && gd_bank == i && gd_last};
      gntn_messages = gntn_sent_q[i] - gntn_seen_q[i] - {2'd0, gn_valid && gn_bank == i};
      if ({1'b0, gntd_credits_q[i]} + {1'b0, gntd_messages} != {1'b0, CREDITS}) credits_differ = 1'b1;
      if ({1'b0, gntn_credits_q[i]} + {1'b0, gntn_messages} != {1'b0, CREDITS}) credits_differ = 1'b1;

      // buffer places
      gntd_held = gntd_sent_q[i] - gntd_popped;
      gntn_held = gntn_sent_q[i] - gntn_popped;
      if (gntd_count[i] != gntd_held || gntn_count[i] != gntn_held || gntd_held > 4'd8 || gntn_held > 3'd4)
        places_differ = 1'b1;
      if ((xb_gntd_valid[i] && gntd_full[i]) || (xb_gntn_valid[i] && gntn_full[i])) refused = 1'b1;

      // pointers, flags and stored tags
      if (gntd_nonempty[i] != (gntd_count[i] != 4'd0) || gntd_full[i] != (gntd_count[i] == 4'd8) ||
          gntd_write[i] - gntd_read[i] != gntd_count[i][2:0])
        buffers_differ = 1'b1;
      if (gntn_nonempty[i] != (gntn_count[i] != 3'd0) || gntn_full[i] != (gntn_count[i] == 3'd4) ||
          gntn_write[i] - gntn_read[i] != gntn_count[i][1:0])
        buffers_differ = 1'b1;
      for (r = 0; r < GNTD_DEPTH; r = r + 1) begin
        beat = gntd_popped + r[3:0];
        slot = gntd_read[i] + r[2:0];
        gntd_entry = gntd_store[i][slot];
        if (r < gntd_count[i] && gntd_entry != {tag_hdr(i, beat[3:1]), 255'd0, beat[0], beat[0], beat[0]})
          buffers_differ = 1'b1;
      end
      for (r = 0; r < GNTN_DEPTH; r = r + 1) begin
        nslot = gntn_read[i] + r[1:0];
        gntn_entry = gntn_store[i][nslot];
        if (r < gntn_count[i] && gntn_entry != tag_hdr(i, gntn_popped + r[2:0])) buffers_differ = 1'b1;
      end

      // the merge is locked on a bank exactly while that bank is between the beats of a message
      mid_banks[i] = gntd_popped[0];
      seen_mid[i]  = gntd_seen_q[i][0];
    end
    if (u_gnt.gntd_mid_q != (mid_banks != 4'd0) ||
        (mid_banks != 4'd0 && u_gnt.gntd_lock_q != mid_banks) ||
        (mid_banks & (mid_banks - 4'd1)) != 4'd0)
      buffers_differ = 1'b1;
    if (gd_mid_q != (seen_mid != 4'd0) || (gd_mid_q && seen_mid != (4'd1 << gd_bank_q)) ||
        (seen_mid & (seen_mid - 4'd1)) != 4'd0)
      buffers_differ = 1'b1;
  end

  always @(*) begin
    if (rst_n && !first_cycle) begin
      if (gd_valid) begin
        gntd_in_bank_order : assert (gd_in_order);
        gntd_beats_together : assert (gd_together);
      end
      if (gn_valid) gntn_in_bank_order : assert (gn_in_order);
      credits_kept : assert (!credits_differ);
      places_kept : assert (!places_differ);
      beat_never_refused : assert (!refused);
      buffers_as_sent : assert (!buffers_differ);
    end
  end

endmodule
