module yl2_iop_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         init_done,
    input logic [  3:0] s_axi_awid,
    input logic [  7:0] s_axi_awlen,
    input logic         s_axi_awvalid,
    input logic         s_axi_awready,
    input logic         s_axi_wlast,
    input logic         s_axi_wvalid,
    input logic         s_axi_wready,
    input logic [  3:0] s_axi_bid,
    input logic [  1:0] s_axi_bresp,
    input logic         s_axi_bvalid,
    input logic         s_axi_bready,
    input logic [  3:0] s_axi_arid,
    input logic [  7:0] s_axi_arlen,
    input logic         s_axi_arvalid,
    input logic         s_axi_arready,
    input logic [  3:0] s_axi_rid,
    input logic [255:0] s_axi_rdata,
    input logic [  1:0] s_axi_rresp,
    input logic         s_axi_rlast,
    input logic         s_axi_rvalid,
    input logic         s_axi_rready,
    input logic         io_req_valid,
    input logic         xb_req_ready,
    input logic [ 61:0] io_req_hdr,
    input logic [255:0] io_req_data,
    input logic [ 31:0] io_req_mask,
    input logic         io_req_last,
    input logic [  3:0] xb_gntd_valid,
    input logic [211:0] xb_gntd_hdr,
    input logic [  3:0] xb_gntd_last,
    input logic [  3:0] xb_gntn_valid,
    input logic [211:0] xb_gntn_hdr,
    input logic         gd_valid,
    input logic         gn_valid,
    input logic         fill_valid,
    input logic         fail_valid,
    input logic         done_valid
);

  localparam int IDS = 16;
  localparam int PER_ID = 16;
  localparam int LINES = 40;
  localparam int GNT_HDR_W = 53;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // no transfer accepted before the initialization walk has ended
  closed_before_init :
  assert property (!init_done |-> !s_axi_arready && !s_axi_awready && !s_axi_wready);
  quiet_before_init :
  assert property (!init_done |-> !s_axi_rvalid && !s_axi_bvalid && !io_req_valid);

  // channel history in flops, compared a cycle later
  logic r_wait_q;
  logic [262:0] r_fields_q;
  logic b_wait_q;
  logic [5:0] b_fields_q;
  logic req_wait_q;
  logic [350:0] req_fields_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_wait_q   <= 1'b0;
      b_wait_q   <= 1'b0;
      req_wait_q <= 1'b0;
    end else begin
      r_wait_q   <= s_axi_rvalid && !s_axi_rready;
      b_wait_q   <= s_axi_bvalid && !s_axi_bready;
      req_wait_q <= io_req_valid && !xb_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    r_fields_q   <= {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast};
    b_fields_q   <= {s_axi_bid, s_axi_bresp};
    req_fields_q <= {io_req_hdr, io_req_data, io_req_mask, io_req_last};
  end

  r_held :
  assert property (r_wait_q |-> s_axi_rvalid && r_fields_q == {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast});
  b_held :
  assert property (b_wait_q |-> s_axi_bvalid && b_fields_q == {s_axi_bid, s_axi_bresp});
  req_held :
  assert property (req_wait_q |-> io_req_valid && req_fields_q == {io_req_hdr, io_req_data, io_req_mask, io_req_last});

  // responses are OKAY or SLVERR only
  r_resp_known :
  assert property (s_axi_rvalid |-> s_axi_rresp == 2'b00 || s_axi_rresp == 2'b10);
  b_resp_known :
  assert property (s_axi_bvalid |-> s_axi_bresp == 2'b00 || s_axi_bresp == 2'b10);

  // every grant beat finds the request it answers
  grant_data_matched :
  assert property (gd_valid |-> fill_valid);
  grant_plain_matched :
  assert property (gn_valid |-> done_valid || fail_valid);

  // every beat of a write line request writes at least one byte
  write_mask_set :
  assert property (io_req_valid && io_req_hdr[51:48] == 4'd6 |-> io_req_mask != 32'd0);

  // per-ID queues of burst lengths, so R and B follow AXI order within an ID
  logic [7:0] read_len[IDS][PER_ID];
  logic [$clog2(PER_ID):0] read_put[IDS];
  logic [$clog2(PER_ID):0] read_take[IDS];
  logic [8:0] read_beat[IDS];
  logic [$clog2(PER_ID):0] write_open[IDS];
  logic [7:0] w_len[PER_ID];
  logic [$clog2(PER_ID):0] w_put;
  logic [$clog2(PER_ID):0] w_take;
  logic [8:0] w_beat;
  logic [$clog2(PER_ID):0] writes_complete;

  // lines in flight from source 8
  logic [LINES-1:0] line_valid;
  logic [41:0] line_addr[LINES];
  logic req_mid;

  logic ar_transfer;
  logic aw_transfer;
  logic r_transfer;
  logic w_transfer;
  logic b_transfer;
  logic req_first;

  assign ar_transfer = s_axi_arvalid && s_axi_arready;
  assign aw_transfer = s_axi_awvalid && s_axi_awready;
  assign r_transfer  = s_axi_rvalid && s_axi_rready;
  assign w_transfer  = s_axi_wvalid && s_axi_wready;
  assign b_transfer  = s_axi_bvalid && s_axi_bready;
  assign req_first   = io_req_valid && xb_req_ready && !req_mid;

  // at most eight transactions of a kind open, counted from the handshakes as a master does
  logic [4:0] reads_open;
  logic [4:0] writes_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      reads_open  <= reads_open + 5'(ar_transfer) - 5'(r_transfer && s_axi_rlast);
      writes_open <= writes_open + 5'(aw_transfer) - 5'(b_transfer);
    end
  end

  // beats of different reads are never interleaved
  logic r_inside_q;
  logic [3:0] r_inside_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_inside_q    <= 1'b0;
      r_inside_id_q <= '0;
    end else if (r_transfer) begin
      r_inside_q    <= !s_axi_rlast;
      r_inside_id_q <= s_axi_rid;
    end
  end

  r_not_interleaved :
  assert property (r_transfer && r_inside_q |-> s_axi_rid == r_inside_id_q);

  ar_within_capacity :
  assert property (ar_transfer |-> reads_open < 5'd8);
  aw_within_capacity :
  assert property (aw_transfer |-> writes_open < 5'd8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        read_put[i]   <= '0;
        read_take[i]  <= '0;
        read_beat[i]  <= '0;
        write_open[i] <= '0;
      end
      w_put           <= '0;
      w_take          <= '0;
      w_beat          <= '0;
      writes_complete <= '0;
      line_valid      <= '0;
      req_mid         <= 1'b0;
    end else begin
      // reads
      if (ar_transfer) begin
        assert (5'(read_put[s_axi_arid] - read_take[s_axi_arid]) < 5'(PER_ID));
        read_len[s_axi_arid][read_put[s_axi_arid][$clog2(PER_ID)-1:0]] <= s_axi_arlen;
        read_put[s_axi_arid] <= read_put[s_axi_arid] + 1'b1;
      end
      if (r_transfer) begin
        assert (read_put[s_axi_rid] != read_take[s_axi_rid])
        else $error("iop: R beat of ID %0d with no read outstanding", s_axi_rid);
        assert (s_axi_rlast == (read_beat[s_axi_rid] ==
                {1'b0, read_len[s_axi_rid][read_take[s_axi_rid][$clog2(PER_ID)-1:0]]}))
        else $error("iop: rlast of ID %0d at beat %0d", s_axi_rid, read_beat[s_axi_rid]);
        if (s_axi_rlast) begin
          read_beat[s_axi_rid] <= '0;
          read_take[s_axi_rid] <= read_take[s_axi_rid] + 1'b1;
        end else begin
          read_beat[s_axi_rid] <= read_beat[s_axi_rid] + 1'b1;
        end
      end

      // writes, W in address order
      if (aw_transfer) begin
        w_len[w_put[$clog2(PER_ID)-1:0]] <= s_axi_awlen;
        w_put <= w_put + 1'b1;
      end
      if (w_transfer) begin
        assert (w_put != w_take) else $error("iop: W accepted ahead of its address");
        assert (s_axi_wlast == (w_beat == {1'b0, w_len[w_take[$clog2(PER_ID)-1:0]]}))
        else $error("iop: wlast disagrees with awlen");
        if (w_beat == {1'b0, w_len[w_take[$clog2(PER_ID)-1:0]]}) begin
          w_beat <= '0;
          w_take <= w_take + 1'b1;
        end else begin
          w_beat <= w_beat + 1'b1;
        end
      end
      writes_complete <= writes_complete
          + {4'd0, w_transfer && w_beat == {1'b0, w_len[w_take[$clog2(PER_ID)-1:0]]}}
          - {4'd0, b_transfer};
      if (b_transfer) begin
        assert (writes_complete != 0) else $error("iop: B before the last W beat");
        assert (write_open[s_axi_bid] != 0) else $error("iop: B of ID %0d with no write", s_axi_bid);
      end
      for (int i = 0; i < IDS; i++) begin
        write_open[i] <= write_open[i] + {4'd0, aw_transfer && s_axi_awid == 4'(i)}
            - {4'd0, b_transfer && s_axi_bid == 4'(i)};
      end

      // one request per line in flight, and every grant answers one
      if (io_req_valid && xb_req_ready) req_mid <= !io_req_last;
      begin
        logic [LINES-1:0] next_valid;
        logic placed;
        next_valid = line_valid;
        for (int b = 0; b < 4; b++) begin
          logic [41:0] gline;
          logic found;
          found = 1'b0;
          if (xb_gntd_valid[b] && xb_gntd_last[b]) begin
            gline = xb_gntd_hdr[b*GNT_HDR_W+:42];
            for (int e = 0; e < LINES; e++) begin
              if (next_valid[e] && line_addr[e] == gline && !found) begin
                next_valid[e] = 1'b0;
                found = 1'b1;
              end
            end
            assert (found) else $error("iop: grant with data for line %h not requested", gline);
          end
          found = 1'b0;
          if (xb_gntn_valid[b]) begin
            gline = xb_gntn_hdr[b*GNT_HDR_W+:42];
            for (int e = 0; e < LINES; e++) begin
              if (next_valid[e] && line_addr[e] == gline && !found) begin
                next_valid[e] = 1'b0;
                found = 1'b1;
              end
            end
            assert (found) else $error("iop: grant for line %h not requested", gline);
          end
        end
        if (req_first) begin
          placed = 1'b0;
          for (int e = 0; e < LINES; e++) begin
            assert (!(line_valid[e] && line_addr[e] == io_req_hdr[47:6]))
            else $error("iop: second request to line %h in flight", io_req_hdr[47:6]);
          end
          for (int e = 0; e < LINES; e++) begin
            if (!next_valid[e] && !placed) begin
              next_valid[e] = 1'b1;
              line_addr[e] <= io_req_hdr[47:6];
              placed = 1'b1;
            end
          end
          assert (placed) else $error("iop: more lines in flight than the port can hold");
        end
        line_valid <= next_valid;
      end
    end
  end

endmodule

bind yl2_iop yl2_iop_sva u_iop_sva (.*);

module yl2_iop_table_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        accept,
    input logic [2:0]  accept_index,
    input logic        release_valid,
    input logic [2:0]  release_index,
    input logic [7:0]  txn_valid,
    input logic [63:0] txn_older
);

  localparam int TXNS = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  taken_entry_free :
  assert property (accept |-> !txn_valid[accept_index]);
  released_entry_used :
  assert property (release_valid |-> txn_valid[release_index]);

  // any two entries in use are ordered one way
  for (genvar t = 0; t < TXNS; t++) begin : gen_row
    not_older_than_itself :
    assert property (txn_valid[t] |-> !txn_older[t*TXNS+t]);
    for (genvar u = t + 1; u < TXNS; u++) begin : gen_pair
      ages_ordered :
      assert property (txn_valid[t] && txn_valid[u] |-> txn_older[t*TXNS+u] != txn_older[u*TXNS+t]);
    end
  end

endmodule

module yl2_iop_walk_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       walk_valid,
    input logic [2:0] walk_index,
    input logic [7:0] waiting,
    input logic [7:0] txn_valid,
    input logic [63:0] txn_older
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the splitter and the W walker hold the oldest transaction they have not finished
  walk_held_when_waiting :
  assert property (walk_valid == (waiting != 8'd0));
  walk_on_oldest :
  assert property (walk_valid |-> waiting[walk_index] && txn_valid[walk_index] &&
      (waiting & txn_older[walk_index*8+:8]) == 8'd0);

endmodule

bind yl2_iop_table yl2_iop_table_sva u_iop_table_sva (.*);

bind yl2_iop_rd yl2_iop_walk_sva u_iop_split_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .walk_valid(split_valid_q),
    .walk_index(split_index_q),
    .waiting   (txn_unsplit_q),
    .txn_valid (txn_valid),
    .txn_older (txn_older)
);

bind yl2_iop_wr yl2_iop_walk_sva u_iop_walk_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .walk_valid(walk_valid_q),
    .walk_index(walk_index_q),
    .waiting   (txn_valid & ~txn_walked_q),
    .txn_valid (txn_valid),
    .txn_older (txn_older)
);

module yl2_iop_rd_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        r_done,
    input logic [2:0]  out_txn,
    input logic [7:0]  txn_valid,
    input logic [7:0]  txn_unsplit_q,
    input logic [7:0]  txn_walked_q,
    input logic        r_has,
    input logic        r_illegal,
    input logic        r_end,
    input logic        r_last,
    input logic        r_both_ready,
    input logic [3:0]  r_slot,
    input logic [15:0] slot_linked_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // an entry is given back only once it has been split and walked
  released_when_finished :
  assert property (r_done |-> txn_valid[out_txn] && !txn_unsplit_q[out_txn] && txn_walked_q[out_txn]);

  // The walker reaches the end of a run with its grant in at least two cycles after the
  // splitter pushed that run and moved on, so the wait for the next run's slot link never holds it.
  link_in_time :
  assert property (r_has && !r_illegal && r_end && !r_last && r_both_ready |-> slot_linked_q[r_slot]);

endmodule

bind yl2_iop_rd yl2_iop_rd_sva u_iop_rd_sva (.*);
