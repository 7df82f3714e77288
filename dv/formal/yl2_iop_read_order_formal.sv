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
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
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
    arid_q    <= s_axi_arid;
    araddr_q  <= s_axi_araddr;
    arlen_q   <= s_axi_arlen;
    arsize_q  <= s_axi_arsize;
    arburst_q <= s_axi_arburst;
  end
  always @(*) begin
    if (!first_cycle && ar_wait_q) begin
      assume (s_axi_arvalid && s_axi_arid == arid_q && s_axi_araddr == araddr_q &&
              s_axi_arlen == arlen_q && s_axi_arsize == arsize_q && s_axi_arburst == arburst_q);
    end
  end

  // Bursts start in the low 256 bytes and are at most four beats long, which still lets a burst
  // cross lines and take several reorder slots. Two IDs are enough for the order of one ID to
  // meet reads of another.
  always @(*) assume (s_axi_araddr[47:8] == 40'd0 && s_axi_arlen < 8'd4 && s_axi_arid[3:1] == 3'd0);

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
    if (ar_transfer) id_q[ar_txn] <= s_axi_arid;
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

  always @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      order_exercised : cover (s_axi_rvalid && s_axi_rlast && younger_same_id);
      table_entry_free : assert (!ar_transfer || !open_q[ar_txn]);
      if (s_axi_rvalid) begin
        r_of_open_read : assert (open_q[answered] && id_q[answered] == s_axi_rid);
        r_in_id_order : assert (!older_same_id);
      end
    end
  end

endmodule
