module yl2_xbar_formal_sva (
    input logic clk,
    input logic rst_sync_n
);

  localparam int SRCS = 9;
  localparam int CORES = 8;
  localparam int BANKS = 4;
  localparam int HDR_W = 62;
  localparam int SRC_LSB = 58;
  localparam int GNT_HDR_W = 53;
  localparam int DEST_LSB = 49;

  wire rst_n = rst_sync_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // crossbar ports, found in the enclosing yl2_top
  wire [SRCS-1:0] src_req_valid = u_xbar.src_req_valid;
  wire [SRCS-1:0] src_req_ready = u_xbar.src_req_ready;
  wire [2*SRCS-1:0] src_req_bank = u_xbar.src_req_bank;
  wire [SRCS-1:0] src_req_last = u_xbar.src_req_last;
  wire [CORES-1:0] src_evict_valid = u_xbar.src_evict_valid;
  wire [CORES-1:0] src_evict_ready = u_xbar.src_evict_ready;
  wire [2*CORES-1:0] src_evict_bank = u_xbar.src_evict_bank;
  wire [CORES-1:0] src_evict_last = u_xbar.src_evict_last;
  wire [BANKS-1:0] xb_req_valid = u_xbar.xb_req_valid;
  wire [BANKS*HDR_W-1:0] xb_req_hdr = u_xbar.xb_req_hdr;
  wire [BANKS-1:0] xb_req_last = u_xbar.xb_req_last;
  wire [BANKS-1:0] xb_evict_valid = u_xbar.xb_evict_valid;
  wire [BANKS*HDR_W-1:0] xb_evict_hdr = u_xbar.xb_evict_hdr;
  wire [BANKS-1:0] xb_evict_last = u_xbar.xb_evict_last;
  wire [BANKS*SRCS-1:0] bk_req_credit = u_xbar.bk_req_credit;
  wire [SRCS*BANKS-1:0] src_req_credit = u_xbar.src_req_credit;
  wire [BANKS*CORES-1:0] bk_evict_credit = u_xbar.bk_evict_credit;
  wire [BANKS-1:0] bk_snp_valid = u_xbar.bk_snp_valid;
  wire [BANKS*CORES-1:0] bk_snp_targets = u_xbar.bk_snp_targets;
  wire [BANKS-1:0] bk_gntd_valid = u_xbar.bk_gntd_valid;
  wire [BANKS*GNT_HDR_W-1:0] bk_gntd_hdr = u_xbar.bk_gntd_hdr;
  wire [BANKS-1:0] bk_gntd_last = u_xbar.bk_gntd_last;
  wire [BANKS-1:0] bk_gntn_valid = u_xbar.bk_gntn_valid;
  wire [BANKS*GNT_HDR_W-1:0] bk_gntn_hdr = u_xbar.bk_gntn_hdr;
  wire [BANKS*CORES-1:0] xb_snp_credit = u_xbar.xb_snp_credit;
  wire [BANKS*SRCS-1:0] xb_gntd_credit = u_xbar.xb_gntd_credit;
  wire [BANKS*SRCS-1:0] xb_gntn_credit = u_xbar.xb_gntn_credit;
  wire [CORES*BANKS-1:0] dst_snp_valid = u_xbar.dst_snp_valid;
  wire [SRCS*BANKS-1:0] dst_gntd_valid = u_xbar.dst_gntd_valid;
  wire [BANKS-1:0] dst_gntd_last = u_xbar.dst_gntd_last;
  wire [SRCS*BANKS-1:0] dst_gntn_valid = u_xbar.dst_gntn_valid;
  wire [CORES*BANKS-1:0] dst_snp_credit = u_xbar.dst_snp_credit;
  wire [SRCS*BANKS-1:0] dst_gntd_credit = u_xbar.dst_gntd_credit;
  wire [SRCS*BANKS-1:0] dst_gntn_credit = u_xbar.dst_gntn_credit;

  // first beats at the crossbar input, per source
  logic [SRCS-1:0] req_second_q;
  logic [CORES-1:0] evict_second_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_second_q   <= '0;
      evict_second_q <= '0;
    end else begin
      for (int s = 0; s < SRCS; s++)
        if (src_req_valid[s] && src_req_ready[s]) req_second_q[s] <= !src_req_last[s];
      for (int s = 0; s < CORES; s++)
        if (src_evict_valid[s] && src_evict_ready[s]) evict_second_q[s] <= !src_evict_last[s];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    logic req_lane_second_q;
    logic evict_lane_second_q;
    logic gntd_lane_second_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_lane_second_q   <= 1'b0;
        evict_lane_second_q <= 1'b0;
        gntd_lane_second_q  <= 1'b0;
      end else begin
        if (xb_req_valid[b]) req_lane_second_q <= !xb_req_last[b];
        if (xb_evict_valid[b]) evict_lane_second_q <= !xb_evict_last[b];
        if (bk_gntd_valid[b]) gntd_lane_second_q <= !bk_gntd_last[b];
      end
    end

    // request and eviction lanes of the cores: credits held at the source, first beats on the
    // crossbar, messages in the bank's slots and credits on their way back add up to the slot
    // count
    for (genvar s = 0; s < CORES; s++) begin : gen_src
      logic sent_q;
      logic return_q;
      logic [3:0] held_q;
      logic [2:0] source_count;
      logic send;
      logic arrive;

      assign send = src_req_valid[s] && src_req_ready[s] && !req_second_q[s] &&
          src_req_bank[2*s+:2] == 2'(b);
      assign arrive = xb_req_valid[b] && !req_lane_second_q && xb_req_hdr[b*HDR_W+SRC_LSB+:4] == 4'(s);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sent_q   <= 1'b0;
          return_q <= 1'b0;
          held_q   <= '0;
        end else begin
          sent_q   <= send;
          return_q <= bk_req_credit[b*SRCS+s];
          held_q   <= held_q + 4'(arrive) - 4'(bk_req_credit[b*SRCS+s]);
        end
      end

      assign source_count = gen_cport[s].u_cport.gen_bank[b].u_req_credit.count_q;

      request_credits_kept :
      assert property (4'(source_count) + 4'(sent_q) + held_q + 4'(return_q) == 4'd4);
    end

    // Request lane of the I/O port. Its credit counters are checked against the port's own
    // traffic by yl2_iop_issue_formal_sva, so here the credits it has not got back are counted
    // at the crossbar input instead of read from the counters, which the build without the
    // port does not have.
    begin : gen_io
      localparam int IO = CORES;
      logic sent_q;
      logic return_q;
      logic [3:0] held_q;
      logic [3:0] outstanding_q;
      logic send;
      logic arrive;

      assign send = src_req_valid[IO] && src_req_ready[IO] && !req_second_q[IO] &&
          src_req_bank[2*IO+:2] == 2'(b);
      assign arrive = xb_req_valid[b] && !req_lane_second_q && xb_req_hdr[b*HDR_W+SRC_LSB+:4] == 4'(IO);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sent_q        <= 1'b0;
          return_q      <= 1'b0;
          held_q        <= '0;
          outstanding_q <= '0;
        end else begin
          sent_q        <= send;
          return_q      <= bk_req_credit[b*SRCS+IO];
          held_q        <= held_q + 4'(arrive) - 4'(bk_req_credit[b*SRCS+IO]);
          outstanding_q <= outstanding_q + 4'(send) - 4'(src_req_credit[IO*BANKS+b]);
        end
      end

      io_request_credits_kept :
      assert property (outstanding_q == 4'(sent_q) + held_q + 4'(return_q) && outstanding_q <= 4'd4);
    end

    for (genvar s = 0; s < CORES; s++) begin : gen_evict
      logic sent_q;
      logic return_q;
      logic [2:0] held_q;
      logic send;
      logic arrive;

      assign send = src_evict_valid[s] && src_evict_ready[s] && !evict_second_q[s] &&
          src_evict_bank[2*s+:2] == 2'(b);
      assign arrive = xb_evict_valid[b] && !evict_lane_second_q &&
          xb_evict_hdr[b*HDR_W+SRC_LSB+:4] == 4'(s);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sent_q   <= 1'b0;
          return_q <= 1'b0;
          held_q   <= '0;
        end else begin
          sent_q   <= send;
          return_q <= bk_evict_credit[b*CORES+s];
          held_q   <= held_q + 3'(arrive) - 3'(bk_evict_credit[b*CORES+s]);
        end
      end

      evict_credits_kept :
      assert property (3'(gen_cport[s].u_cport.gen_bank[b].u_evict_credit.count_q) + 3'(sent_q) +
                       held_q + 3'(return_q) == 3'd2);
    end

    // response lanes to the cores: credits the bank has given out equal messages on the
    // crossbar, messages in the core port's buffers and credits on their way back
    for (genvar c = 0; c < CORES; c++) begin : gen_core
      logic snp_sent_q;
      logic snp_return_q;
      logic [2:0] snp_out_q;
      logic [2:0] snp_held_q;
      logic gntd_sent_q;
      logic gntd_return_q;
      logic [3:0] gntd_out_q;
      logic [3:0] gntd_held_q;
      logic gntn_sent_q;
      logic gntn_return_q;
      logic [3:0] gntn_out_q;
      logic [3:0] gntn_held_q;
      logic snp_send;
      logic gntd_send;
      logic gntn_send;
      logic snp_leave;
      logic gntd_leave;
      logic gntn_leave;
      logic gnt_taken;

      assign snp_send = bk_snp_valid[b] && bk_snp_targets[b*CORES+c];
      assign gntd_send = bk_gntd_valid[b] && !gntd_lane_second_q &&
          bk_gntd_hdr[b*GNT_HDR_W+DEST_LSB+:4] == 4'(c);
      assign gntn_send = bk_gntn_valid[b] && bk_gntn_hdr[b*GNT_HDR_W+DEST_LSB+:4] == 4'(c);
      assign snp_leave = gen_cport[c].u_cport.core_snp_valid && gen_cport[c].u_cport.core_snp_ready &&
          gen_cport[c].u_cport.core_snp_line[1:0] == 2'(b);
      assign gnt_taken = gen_cport[c].u_cport.core_gnt_valid && gen_cport[c].u_cport.core_gnt_ready &&
          gen_cport[c].u_cport.core_gnt_line[1:0] == 2'(b);
      assign gntd_leave = gnt_taken && gen_cport[c].u_cport.core_gnt_has_data &&
          gen_cport[c].u_cport.core_gnt_last;
      assign gntn_leave = gnt_taken && !gen_cport[c].u_cport.core_gnt_has_data;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          snp_sent_q    <= 1'b0;
          snp_return_q  <= 1'b0;
          snp_out_q     <= '0;
          snp_held_q    <= '0;
          gntd_sent_q   <= 1'b0;
          gntd_return_q <= 1'b0;
          gntd_out_q    <= '0;
          gntd_held_q   <= '0;
          gntn_sent_q   <= 1'b0;
          gntn_return_q <= 1'b0;
          gntn_out_q    <= '0;
          gntn_held_q   <= '0;
        end else begin
          snp_sent_q    <= snp_send;
          snp_return_q  <= dst_snp_credit[c*BANKS+b];
          snp_out_q     <= snp_out_q + 3'(snp_send) - 3'(xb_snp_credit[b*CORES+c]);
          snp_held_q    <= snp_held_q + 3'(dst_snp_valid[c*BANKS+b]) - 3'(snp_leave);
          gntd_sent_q   <= gntd_send;
          gntd_return_q <= dst_gntd_credit[c*BANKS+b];
          gntd_out_q    <= gntd_out_q + 4'(gntd_send) - 4'(xb_gntd_credit[b*SRCS+c]);
          gntd_held_q   <= gntd_held_q + 4'(dst_gntd_valid[c*BANKS+b] && !dst_gntd_last[b]) -
              4'(gntd_leave);
          gntn_sent_q   <= gntn_send;
          gntn_return_q <= dst_gntn_credit[c*BANKS+b];
          gntn_out_q    <= gntn_out_q + 4'(gntn_send) - 4'(xb_gntn_credit[b*SRCS+c]);
          gntn_held_q   <= gntn_held_q + 4'(dst_gntn_valid[c*BANKS+b]) - 4'(gntn_leave);
        end
      end

      snoop_credits_kept :
      assert property (snp_out_q == 3'(snp_sent_q) + snp_held_q + 3'(snp_return_q) &&
                       snp_out_q <= 3'd2);
      grant_data_credits_kept :
      assert property (gntd_out_q == 4'(gntd_sent_q) + gntd_held_q + 4'(gntd_return_q) &&
                       gntd_out_q <= 4'd4);
      grant_credits_kept :
      assert property (gntn_out_q == 4'(gntn_sent_q) + gntn_held_q + 4'(gntn_return_q) &&
                       gntn_out_q <= 4'd4);
    end
  end

endmodule

bind yl2_top yl2_xbar_formal_sva u_xbar_formal_sva (.*);
