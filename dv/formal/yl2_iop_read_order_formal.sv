module yl2_iop_read_order_formal (
    input clk,
    input rst_n,

    // AXI read master
    input [3:0] s_axi_arid,
    input [47:0] s_axi_araddr,
    input [7:0] s_axi_arlen,
    input [2:0] s_axi_arsize,
    input [1:0] s_axi_arburst,
    input s_axi_arvalid,
    input s_axi_rready,

    // issue stage
    input rq_ready,
    input fill_valid,
    input [3:0] fill_slot,
    input fill_beat,
    input fill_poison,
    input fill_error,
    input fail_valid,
    input [3:0] fail_slot
);

  reg first_cycle = 1'b1;
  always @(posedge clk) first_cycle <= 1'b0;
  always @(*) begin
    if (first_cycle) assume (!rst_n);
    else assume (rst_n);
  end

  // Bursts start in the low 256 bytes and are at most four beats long, which still lets a burst
  // cross lines and take several reorder slots. Two IDs are enough for the order of one ID to
  // meet reads of another.
  wire [3:0] ar_id = {3'd0, s_axi_arid[0]};
  wire [47:0] ar_addr = {40'd0, s_axi_araddr[7:0]};
  wire [7:0] ar_len = {6'd0, s_axi_arlen[1:0]};

  wire s_axi_arready;
  wire [3:0] s_axi_rid;
  wire s_axi_rlast;
  wire s_axi_rvalid;
  wire rq_valid;
  wire [3:0] rq_slot;

  yl2_iop_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (1'b1),
      .s_axi_arid   (ar_id),
      .s_axi_araddr (ar_addr),
      .s_axi_arlen  (ar_len),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (),
      .s_axi_rresp  (),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .rq_valid     (rq_valid),
      .rq_ready     (rq_ready),
      .rq_line      (),
      .rq_slot      (rq_slot),
      .fill_valid   (fill_valid),
      .fill_slot    (fill_slot),
      .fill_beat    (fill_beat),
      .fill_data    (256'd0),
      .fill_poison  (fill_poison),
      .fill_error   (fill_error),
      .fail_valid   (fail_valid),
      .fail_slot    (fail_slot)
  );

  // address channel held until taken
  reg ar_wait_q;
  reg [3:0] arid_q;
  reg [47:0] araddr_q;
  reg [7:0] arlen_q;
  reg [2:0] arsize_q;
  reg [1:0] arburst_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_wait_q <= 1'b0;
    else ar_wait_q <= s_axi_arvalid && !s_axi_arready;
  end
  always @(posedge clk) begin
    arid_q    <= ar_id;
    araddr_q  <= ar_addr;
    arlen_q   <= ar_len;
    arsize_q  <= s_axi_arsize;
    arburst_q <= s_axi_arburst;
  end
  always @(*) begin
    if (!first_cycle && ar_wait_q) begin
      assume (s_axi_arvalid && ar_id == arid_q && ar_addr == araddr_q && ar_len == arlen_q &&
              s_axi_arsize == arsize_q && s_axi_arburst == arburst_q);
    end
  end

  // the issue stage answers each line requested once, with two beats or one failure
  reg [15:0] asked_q;
  reg [15:0] beat0_q;
  reg [15:0] beat1_q;
  wire rq_transfer = rq_valid && rq_ready;
  integer n;

  always @(*) begin
    if (fill_valid) begin
      assume (asked_q[fill_slot]);
      assume (fill_beat ? !beat1_q[fill_slot] : !beat0_q[fill_slot]);
    end
    if (fail_valid) assume (asked_q[fail_slot] && !beat0_q[fail_slot] && !beat1_q[fail_slot]);
    if (fill_valid && fail_valid) assume (fill_slot != fail_slot);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_q <= 16'd0;
      beat0_q <= 16'd0;
      beat1_q <= 16'd0;
    end else begin
      for (n = 0; n < 16; n = n + 1) begin
        if (rq_transfer && rq_slot == n) begin
          asked_q[n] <= 1'b1;
          beat0_q[n] <= 1'b0;
          beat1_q[n] <= 1'b0;
        end else if ((fail_valid && fail_slot == n) ||
                     (fill_valid && fill_slot == n && (fill_beat ? beat0_q[n] : beat1_q[n]))) begin
          asked_q[n] <= 1'b0;
          beat0_q[n] <= 1'b0;
          beat1_q[n] <= 1'b0;
        end else if (fill_valid && fill_slot == n) begin
          if (fill_beat) beat1_q[n] <= 1'b1;
          else beat0_q[n] <= 1'b1;
        end
      end
    end
  end

  // open reads at the entry the table assigns at AR, in AR order
  wire ar_transfer = s_axi_arvalid && s_axi_arready;
  wire r_done = s_axi_rvalid && s_axi_rready && s_axi_rlast;
  wire [2:0] ar_txn = u_rd.ar_index;
  wire [2:0] answered = u_rd.out_txn;

  reg [7:0] open_q;
  reg [3:0] id_q[0:7];
  reg [7:0] before_q[0:7];
  integer k;

  wire [7:0] released = r_done ? (8'd1 << answered) : 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 8'd0;
      for (k = 0; k < 8; k = k + 1) before_q[k] <= 8'd0;
    end else begin
      open_q <= (open_q & ~released) | (ar_transfer ? 8'd1 << ar_txn : 8'd0);
      for (k = 0; k < 8; k = k + 1) begin
        if (ar_transfer && ar_txn == k) before_q[k] <= open_q & ~released;
        else if (ar_transfer) before_q[k][ar_txn] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_transfer) id_q[ar_txn] <= ar_id;
  end

  // an R beat belongs to an open read of its ID, and no older read of that ID is still open
  reg older_same_id;
  always @(*) begin
    older_same_id = 1'b0;
    for (k = 0; k < 8; k = k + 1) begin
      if (k != answered && open_q[k] && id_q[k] == s_axi_rid && before_q[answered][k])
        older_same_id = 1'b1;
    end
  end

  // a younger read of the ID answered is waiting, the case the order is about
  reg younger_same_id;
  always @(*) begin
    younger_same_id = 1'b0;
    for (k = 0; k < 8; k = k + 1) begin
      if (k != answered && open_q[k] && id_q[k] == s_axi_rid && before_q[k][answered])
        younger_same_id = 1'b1;
    end
  end

  // Beats on their way to R, oldest first: the three places of the R queue, the beat read last
  // (pend) and the read on the walker, which has no beat yet.
  localparam PLACES = 5;
  localparam PEND = 3;
  localparam WALKER = 4;

  wire [1:0] out_read = u_rd.u_r_out.read_ptr;
  wire [1:0] out_write = u_rd.u_r_out.write_ptr;
  wire [1:0] out_count = u_rd.u_r_out.count_q;

  reg [PLACES-1:0] place_valid;
  reg [PLACES-1:0] place_last;
  reg [2:0] place_txn[0:PLACES-1];
  reg [3:0] place_id[0:PLACES-1];
  reg [1:0] slot;
  reg [265:0] entry;
  integer r;
  always @(*) begin
    for (r = 0; r < 3; r = r + 1) begin
      slot = (out_read + r >= 3) ? out_read + r - 3 : out_read + r;
      entry = u_rd.u_r_out.storage[slot];
      place_valid[r] = r < out_count;
      place_txn[r] = entry[265:263];
      place_id[r] = entry[262:259];
      place_last[r] = entry[0];
    end
    place_valid[PEND] = u_rd.pend_q;
    place_txn[PEND] = u_rd.pend_txn_q;
    place_id[PEND] = u_rd.pend_id_q;
    place_last[PEND] = u_rd.pend_last_q;
    place_valid[WALKER] = u_rd.r_mid_q;
    place_txn[WALKER] = u_rd.r_txn_q;
    place_id[WALKER] = id_q[u_rd.r_txn_q];
    place_last[WALKER] = 1'b0;
  end

  // the read chosen to start on the walker next
  wire next_waits = u_rd.next_valid_q && !u_rd.r_mid_q;
  wire [2:0] next_txn = u_rd.next_txn_q;
  wire [7:0] walked = u_rd.txn_walked_q;

  // older open reads of an ID have their last beat in a place before the given one
  function automatic older_done;
    input [2:0] txn;
    input integer place;
    integer o;
    integer q;
    reg found;
    begin
      older_done = 1'b1;
      for (o = 0; o < 8; o = o + 1) begin
        if (o != txn && open_q[o] && before_q[txn][o] && id_q[o] == id_q[txn]) begin
          found = 1'b0;
          for (q = 0; q < PEND + 1; q = q + 1)
            if (q < place && place_valid[q] && place_txn[q] == o && place_last[q]) found = 1'b1;
          if (!found) older_done = 1'b0;
        end
      end
    end
  endfunction

  reg shadow_differs;
  reg age_differs;
  reg queue_differs;
  reg place_differs;
  reg beat_after_last;
  reg walked_lost;
  reg unwalked_beat;
  reg older_behind;
  integer k2;
  integer q2;
  integer o2;
  reg found2;
  always @(*) begin
    shadow_differs = open_q != u_rd.u_table.txn_valid;
    for (k2 = 0; k2 < 8; k2 = k2 + 1) begin
      if (before_q[k2] != u_rd.u_table.older_q[k2]) shadow_differs = 1'b1;
      if (open_q[k2] && id_q[k2] != u_rd.u_table.id_q[k2]) shadow_differs = 1'b1;
    end

    // the open reads are in one order
    age_differs = 1'b0;
    for (k2 = 0; k2 < 8; k2 = k2 + 1) begin
      if (before_q[k2][k2]) age_differs = 1'b1;
      for (q2 = 0; q2 < 8; q2 = q2 + 1) begin
        if (k2 != q2 && open_q[k2] && open_q[q2] && before_q[k2][q2] == before_q[q2][k2])
          age_differs = 1'b1;
        for (o2 = 0; o2 < 8; o2 = o2 + 1)
          if (open_q[k2] && open_q[q2] && open_q[o2] && before_q[k2][q2] && before_q[q2][o2] &&
              !before_q[k2][o2])
            age_differs = 1'b1;
      end
    end

    queue_differs = out_read > 2'd2 || out_write > 2'd2 ||
        out_count != (u_rd.u_r_out.full_q ? 2'd3 :
                      (out_write >= out_read ? out_write - out_read : out_write + 2'd3 - out_read)) ||
        u_rd.u_r_out.full_q != (out_count == 2'd3 && out_write == out_read) ||
        u_rd.u_r_out.nonempty_q != (out_count != 2'd0) ||
        ({1'b0, out_count} + {2'b00, u_rd.pend_q}) > 3'd3;

    place_differs = 1'b0;
    beat_after_last = 1'b0;
    unwalked_beat = 1'b0;
    older_behind = 1'b0;
    for (k2 = 0; k2 < PLACES; k2 = k2 + 1) begin
      if (place_valid[k2]) begin
        if (!open_q[place_txn[k2]] || place_id[k2] != id_q[place_txn[k2]]) place_differs = 1'b1;
        if (!walked[place_txn[k2]] && !(u_rd.r_mid_q && u_rd.r_txn_q == place_txn[k2]))
          unwalked_beat = 1'b1;
        if (!older_done(place_txn[k2], k2)) older_behind = 1'b1;
        for (q2 = k2 + 1; q2 < PLACES; q2 = q2 + 1)
          if (place_valid[q2] && place_txn[q2] == place_txn[k2] && place_last[k2]) beat_after_last = 1'b1;
      end
    end
    if (u_rd.r_mid_q && walked[u_rd.r_txn_q]) place_differs = 1'b1;
    if (next_waits && (!open_q[next_txn] || walked[next_txn] || !older_done(next_txn, PEND + 1)))
      older_behind = 1'b1;

    walked_lost = 1'b0;
    for (k2 = 0; k2 < 8; k2 = k2 + 1) begin
      if (open_q[k2] && walked[k2]) begin
        found2 = 1'b0;
        for (q2 = 0; q2 < PEND + 1; q2 = q2 + 1)
          if (place_valid[q2] && place_txn[q2] == k2 && place_last[q2]) found2 = 1'b1;
        if (!found2) walked_lost = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first_cycle) order_exercised : cover (s_axi_rvalid && s_axi_rlast && younger_same_id);
  end

  always @(*) begin
    if (rst_n && !first_cycle) begin
      table_entry_free : assert (!ar_transfer || !open_q[ar_txn]);
      if (s_axi_rvalid) begin
        r_of_open_read : assert (open_q[answered] && id_q[answered] == s_axi_rid);
        r_in_id_order : assert (!older_same_id);
      end

      // helper invariants of the induction
      shadow_matches_table : assert (!shadow_differs);
      reads_in_age_order : assert (!age_differs);
      r_queue_consistent : assert (!queue_differs);
      beats_of_open_reads : assert (!place_differs);
      nothing_after_last_beat : assert (!beat_after_last);
      walked_read_in_queue : assert (!walked_lost);
      beats_of_walked_reads : assert (!unwalked_beat);
      older_reads_ahead : assert (!older_behind);
    end
  end

endmodule
