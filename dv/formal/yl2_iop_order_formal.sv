module yl2_iop_order_formal (
    input clk,
    input rst_n,

    // AXI write master
    input [3:0] s_axi_awid,
    input [47:0] s_axi_awaddr,
    input [7:0] s_axi_awlen,
    input [2:0] s_axi_awsize,
    input [1:0] s_axi_awburst,
    input s_axi_awvalid,
    input [31:0] s_axi_wstrb,
    input s_axi_wvalid,
    input s_axi_bready,

    // issue stage
    input wq_ready,
    input done_valid,
    input [2:0] done_txn,
    input done_error
);

  reg first_cycle = 1'b1;
  always @(posedge clk) first_cycle <= 1'b0;
  always @(*) begin
    if (first_cycle) assume (!rst_n);
    else assume (rst_n);
  end

  wire s_axi_awready;
  wire s_axi_wready;
  wire [3:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  wire s_axi_bvalid;
  wire wq_valid;
  wire [2:0] wq_txn;

  yl2_iop_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (1'b1),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (256'd0),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .wq_valid     (wq_valid),
      .wq_ready     (wq_ready),
      .wq_line      (),
      .wq_data      (),
      .wq_mask      (),
      .wq_txn       (wq_txn),
      .done_valid   (done_valid),
      .done_txn     (done_txn),
      .done_error   (done_error)
  );

  // address channel held until taken
  reg aw_wait_q;
  reg [3:0] awid_q;
  reg [47:0] awaddr_q;
  reg [7:0] awlen_q;
  reg [2:0] awsize_q;
  reg [1:0] awburst_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_wait_q <= 1'b0;
    else aw_wait_q <= s_axi_awvalid && !s_axi_awready;
  end
  always @(posedge clk) begin
    awid_q    <= s_axi_awid;
    awaddr_q  <= s_axi_awaddr;
    awlen_q   <= s_axi_awlen;
    awsize_q  <= s_axi_awsize;
    awburst_q <= s_axi_awburst;
  end
  always @(*) begin
    if (!first_cycle && aw_wait_q) begin
      assume (s_axi_awvalid && s_axi_awid == awid_q && s_axi_awaddr == awaddr_q &&
              s_axi_awlen == awlen_q && s_axi_awsize == awsize_q && s_axi_awburst == awburst_q);
    end
  end

  // shadow of the transactions, kept at the entry the table assigns at AW
  wire aw_transfer = s_axi_awvalid && s_axi_awready;
  wire w_transfer = s_axi_wvalid && s_axi_wready;
  wire b_transfer = s_axi_bvalid && s_axi_bready;
  wire wq_pop = wq_valid && wq_ready;
  wire [2:0] aw_txn = u_wr.aw_index;
  wire line_queued = u_wr.w_push;
  wire [2:0] line_queued_txn = u_wr.walk_index_q;
  wire [2:0] answered = u_wr.b_txn_q;

  reg [8:0] w_left_q;
  reg w_busy_q;
  reg [7:0] open_q;
  reg [7:0] walked_q;
  reg [3:0] id_q[0:7];
  reg [7:0] len_q[0:7];
  reg [7:0] before_q[0:7];
  reg [6:0] queued_q[0:7];
  reg [6:0] issued_q[0:7];
  integer k;
  integer j;

  // AW order, bit j of before_q[k] set when entry j was taken before entry k
  wire [7:0] released = b_transfer ? (8'd1 << answered) : 8'd0;
  wire [7:0] unwalked = open_q & ~walked_q;

  // W goes to the oldest open write not yet walked
  reg w_pending;
  reg [2:0] w_txn;
  reg [7:0] w_onehot;
  always @(*) begin
    w_pending = |unwalked;
    w_txn = 3'd0;
    for (k = 0; k < 8; k = k + 1) begin
      w_onehot[k] = unwalked[k] && !(|(unwalked & before_q[k]));
      if (w_onehot[k]) w_txn = k[2:0];
    end
  end

  wire [8:0] w_beats = w_busy_q ? w_left_q : {1'b0, len_q[w_txn]} + 9'd1;
  wire w_done = w_transfer && w_beats == 9'd1;

  // the issue stage holds at most 16 write lines and grants only lines it holds
  reg [7:0] issued_total;
  always @(*) begin
    issued_total = 8'd0;
    for (k = 0; k < 8; k = k + 1) issued_total = issued_total + {1'b0, issued_q[k]};
    if (done_valid) assume (issued_q[done_txn] != 7'd0);
    if (wq_ready) assume (issued_total < 8'd16);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_left_q <= 9'd0;
      w_busy_q <= 1'b0;
      open_q   <= 8'd0;
      walked_q <= 8'd0;
      for (k = 0; k < 8; k = k + 1) begin
        before_q[k] <= 8'd0;
        queued_q[k] <= 7'd0;
        issued_q[k] <= 7'd0;
      end
    end else begin
      if (w_transfer) begin
        w_busy_q <= !w_done;
        w_left_q <= w_beats - 9'd1;
        if (w_done) walked_q[w_txn] <= 1'b1;
      end
      if (b_transfer) open_q[answered] <= 1'b0;
      if (aw_transfer) begin
        open_q[aw_txn]   <= 1'b1;
        walked_q[aw_txn] <= 1'b0;
      end
      for (k = 0; k < 8; k = k + 1) begin
        if (aw_transfer && aw_txn == k) begin
          before_q[k] <= open_q & ~released;
          queued_q[k] <= 7'd0;
          issued_q[k] <= 7'd0;
        end else begin
          if (aw_transfer) before_q[k][aw_txn] <= 1'b0;
          queued_q[k] <= queued_q[k] + {6'd0, line_queued && line_queued_txn == k} -
              {6'd0, wq_pop && wq_txn == k};
          issued_q[k] <= issued_q[k] + {6'd0, wq_pop && wq_txn == k} -
              {6'd0, done_valid && done_txn == k};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (aw_transfer) begin
      id_q[aw_txn]  <= s_axi_awid;
      len_q[aw_txn] <= s_axi_awlen;
    end
  end

  // a B presented answers the oldest open write of its ID, and only once all its lines are granted
  reg older_same_id;
  always @(*) begin
    older_same_id = 1'b0;
    for (k = 0; k < 8; k = k + 1) begin
      if (k != answered && open_q[k] && id_q[k] == s_axi_bid && before_q[answered][k])
        older_same_id = 1'b1;
    end
  end

  wire answered_complete = walked_q[answered] && queued_q[answered] == 7'd0 &&
      issued_q[answered] == 7'd0;

  // induction helpers: the shadow agrees with the table, the walk and the write queue
  wire [1:0] wq_count = u_wr.u_wq_fifo.count_q;
  wire wq_read_ptr = u_wr.u_wq_fifo.read_ptr;
  wire [2:0] wq_head_txn = u_wr.u_wq_fifo.storage[wq_read_ptr][2:0];
  wire [2:0] wq_tail_txn = u_wr.u_wq_fifo.storage[!wq_read_ptr][2:0];
  reg [17:0] shadow_differs;
  reg [6:0] queued_sum;
  reg [6:0] queued_in_fifo;
  reg [7:0] table_older;
  integer i;
  always @(*) begin
    shadow_differs = 18'd0;
    queued_sum = 7'd0;
    if (u_wr.walk_valid_q != w_pending || (w_pending && u_wr.walk_onehot != w_onehot) ||
        w_busy_q != u_wr.w_mid_q || (w_busy_q && !w_pending))
      shadow_differs[0] = 1'b1;
    if (w_busy_q && w_left_q != {1'b0, u_wr.w_left_q} + 9'd1) shadow_differs[1] = 1'b1;
    if (u_wr.u_wq_fifo.nonempty_q != (wq_count != 2'd0) || u_wr.u_wq_fifo.full_q != (wq_count == 2'd2) ||
        (u_wr.u_wq_fifo.write_ptr != wq_read_ptr) != (wq_count == 2'd1) || wq_count > 2'd2)
      shadow_differs[3] = 1'b1;
    if (s_axi_bvalid && !(open_q[answered] && u_wr.txn_answered_q[answered] &&
                          id_q[answered] == s_axi_bid))
      shadow_differs[4] = 1'b1;
    for (k = 0; k < 8; k = k + 1) begin
      queued_in_fifo = {6'd0, wq_count != 2'd0 && wq_head_txn == k} +
          {6'd0, wq_count == 2'd2 && wq_tail_txn == k};
      queued_sum = queued_sum + queued_q[k];
      table_older = u_wr.u_table.older_q[k];
      if (queued_q[k] > 7'd2 || issued_q[k] > 7'd16) shadow_differs[16] = 1'b1;
      if (!open_q[k] && (queued_q[k] != 7'd0 || issued_q[k] != 7'd0)) shadow_differs[16] = 1'b1;
      if (open_q[k] != u_wr.txn_valid[k]) shadow_differs[5] = 1'b1;
      if (open_q[k]) begin
        if (before_q[k][k] || ((table_older ^ before_q[k]) & open_q) != 8'd0) shadow_differs[6] = 1'b1;
        for (j = 0; j < 8; j = j + 1) begin
          if (j != k && open_q[j]) begin
            if (before_q[k][j] == before_q[j][k]) shadow_differs[2] = 1'b1;
            if (walked_q[j] && !walked_q[k] && !before_q[k][j]) shadow_differs[7] = 1'b1;
            for (i = 0; i < 8; i = i + 1) begin
              if (open_q[i] && before_q[k][j] && before_q[j][i] && !before_q[k][i]) shadow_differs[2] = 1'b1;
            end
          end
        end
        if (id_q[k] != u_wr.u_table.id_q[k] || len_q[k] != u_wr.u_table.len_q[k]) shadow_differs[8] = 1'b1;
        if (walked_q[k] != u_wr.txn_walked_q[k]) shadow_differs[9] = 1'b1;
        if (queued_q[k] + issued_q[k] != u_wr.txn_pending_q[k]) shadow_differs[10] = 1'b1;
        if (queued_q[k] != queued_in_fifo) shadow_differs[11] = 1'b1;
        if (u_wr.txn_answered_q[k] && !(s_axi_bvalid && answered == k)) shadow_differs[13] = 1'b1;
        if (u_wr.txn_answered_q[k] && !(walked_q[k] && queued_q[k] == 7'd0 && issued_q[k] == 7'd0))
          shadow_differs[14] = 1'b1;
        if (!walked_q[k] && (u_wr.txn_answered_q[k] || queued_q[k] != 7'd0 || issued_q[k] != 7'd0) &&
            !(k == w_txn))
          shadow_differs[15] = 1'b1;
      end
    end
    if (queued_sum != {5'd0, wq_count} || issued_total > 8'd16) shadow_differs[17] = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      shadow_matches : assert (shadow_differs == 18'd0);
      table_entry_free : assert (!aw_transfer || !open_q[aw_txn]);
      if (s_axi_bvalid) begin
        b_of_open_write : assert (open_q[answered] && id_q[answered] == s_axi_bid);
        b_after_all_lines : assert (answered_complete);
        b_in_id_order : assert (!older_same_id);
      end
    end
  end

endmodule
