module yl2_xbar_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  8:0] src_req_valid,
    input logic [  8:0] src_req_ready,
    input logic [ 17:0] src_req_bank,
    input logic [557:0] src_req_hdr,
    input logic [  8:0] src_req_last,
    input logic [ 35:0] src_req_credit,
    input logic [  7:0] src_evict_valid,
    input logic [  7:0] src_evict_ready,
    input logic [ 15:0] src_evict_bank,
    input logic [  7:0] src_evict_last,
    input logic [ 31:0] src_evict_credit,
    input logic [  7:0] src_srsp_valid,
    input logic [  7:0] src_srsp_ready,
    input logic [ 15:0] src_srsp_bank,
    input logic [  7:0] src_srsp_last,
    input logic [ 31:0] dst_snp_credit,
    input logic [ 35:0] dst_gntd_credit,
    input logic [ 35:0] dst_gntn_credit,
    input logic [ 31:0] dst_snp_valid,
    input logic [ 35:0] dst_gntd_valid,
    input logic [ 35:0] dst_gntn_valid,
    input logic [  3:0] xb_req_valid,
    input logic [  3:0] xb_evict_valid,
    input logic [  3:0] xb_srsp_valid,
    input logic [ 31:0] xb_snp_credit,
    input logic [ 35:0] xb_gntd_credit,
    input logic [ 35:0] xb_gntn_credit,
    input logic [ 35:0] bk_req_credit,
    input logic [ 31:0] bk_evict_credit,
    input logic [  3:0] bk_snp_valid,
    input logic [ 31:0] bk_snp_targets,
    input logic [  3:0] bk_gntd_valid,
    input logic [211:0] bk_gntd_hdr,
    input logic [  3:0] bk_gntd_last,
    input logic [  3:0] bk_gntn_valid,
    input logic [211:0] bk_gntn_hdr
);

  localparam int SRCS = 9;
  localparam int CORES = 8;
  localparam int BANKS = 4;
  localparam int HDR_W = 62;
  localparam logic [3:0] OPC_PREFETCH = 4'd8;
  localparam int GNT_HDR_W = 53;
  localparam int DEST_LSB = 49;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // $past on combinational nets samples the wrong cycle in Verilator 5.052, so history is kept
  // in explicit flops
  logic [SRCS-1:0] req_wait_q;
  logic [2*SRCS-1:0] req_bank_q;
  logic [SRCS*HDR_W-1:0] req_hdr_q;
  logic [SRCS-1:0] req_prefetch_q;
  logic [CORES-1:0] evict_wait_q;
  logic [SRCS*BANKS-1:0] req_credit_q;
  logic [CORES*BANKS-1:0] evict_credit_q;
  logic [BANKS*SRCS-1:0] gntd_credit_q;
  logic [BANKS*SRCS-1:0] gntn_credit_q;
  logic [BANKS*CORES-1:0] snp_credit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q     <= '0;
      evict_wait_q   <= '0;
      req_credit_q   <= '0;
      evict_credit_q <= '0;
      gntd_credit_q  <= '0;
      gntn_credit_q  <= '0;
      snp_credit_q   <= '0;
    end else begin
      req_wait_q     <= src_req_valid & ~src_req_ready;
      evict_wait_q   <= src_evict_valid & ~src_evict_ready;
      req_credit_q   <= bk_req_credit;
      evict_credit_q <= bk_evict_credit;
      gntd_credit_q  <= dst_gntd_credit;
      gntn_credit_q  <= dst_gntn_credit;
      snp_credit_q   <= dst_snp_credit;
    end
  end

  always_ff @(posedge clk) begin
    req_bank_q <= src_req_bank;
    req_hdr_q  <= src_req_hdr;
    for (int s = 0; s < SRCS; s++) req_prefetch_q[s] <= src_req_hdr[s*HDR_W+48+:4] == OPC_PREFETCH;
  end

  // request side, per source
  for (genvar s = 0; s < SRCS; s++) begin : gen_src
    req_ready_needs_valid :
    assert property (src_req_ready[s] |-> src_req_valid[s]);
    // a prefetch that waits may be withdrawn, every other request is held
    req_valid_held :
    assert property (req_wait_q[s] && !req_prefetch_q[s] |-> src_req_valid[s]);
    req_fields_held :
    assert property (req_wait_q[s] && !req_prefetch_q[s] |->
        src_req_bank[2*s+:2] == req_bank_q[2*s+:2] && src_req_hdr[s*HDR_W+:HDR_W] == req_hdr_q[s*HDR_W+:HDR_W]);
  end

  for (genvar s = 0; s < CORES; s++) begin : gen_core
    evict_ready_needs_valid :
    assert property (src_evict_ready[s] |-> src_evict_valid[s]);
    evict_valid_held :
    assert property (evict_wait_q[s] |-> src_evict_valid[s]);
    srsp_ready_needs_valid :
    assert property (src_srsp_ready[s] |-> src_srsp_valid[s]);
  end

  // one beat per bank and lane, registered, two-beat messages kept together
  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    logic [SRCS-1:0] req_won;
    logic [CORES-1:0] evict_won;
    logic [CORES-1:0] srsp_won;
    logic [SRCS-1:0] req_owner;
    logic [CORES-1:0] evict_owner;
    logic [CORES-1:0] srsp_owner;
    logic gntd_second;
    logic [GNT_HDR_W-1:0] gntd_first_hdr;
    logic req_won_q;
    logic evict_won_q;
    logic srsp_won_q;
    logic snp_valid_q;
    logic [CORES-1:0] snp_targets_q;
    logic gntd_valid_q;
    logic gntn_valid_q;
    logic [3:0] gntd_dest_q;
    logic [3:0] gntn_dest_q;

    for (genvar s = 0; s < SRCS; s++) begin : gen_req_won
      assign req_won[s] = src_req_valid[s] && src_req_ready[s] && src_req_bank[2*s+:2] == b;
    end
    for (genvar s = 0; s < CORES; s++) begin : gen_core_won
      assign evict_won[s] = src_evict_valid[s] && src_evict_ready[s] && src_evict_bank[2*s+:2] == b;
      assign srsp_won[s] = src_srsp_valid[s] && src_srsp_ready[s] && src_srsp_bank[2*s+:2] == b;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_owner <= '0;
        evict_owner <= '0;
        srsp_owner <= '0;
        gntd_second <= 1'b0;
        req_won_q <= 1'b0;
        evict_won_q <= 1'b0;
        srsp_won_q <= 1'b0;
        snp_valid_q <= 1'b0;
        gntd_valid_q <= 1'b0;
        gntn_valid_q <= 1'b0;
      end else begin
        req_won_q     <= req_won != 0;
        evict_won_q   <= evict_won != 0;
        srsp_won_q    <= srsp_won != 0;
        snp_valid_q   <= bk_snp_valid[b];
        snp_targets_q <= bk_snp_targets[b*CORES+:CORES];
        gntd_valid_q  <= bk_gntd_valid[b];
        gntn_valid_q  <= bk_gntn_valid[b];
        gntd_dest_q   <= bk_gntd_hdr[b*GNT_HDR_W+DEST_LSB+:4];
        gntn_dest_q   <= bk_gntn_hdr[b*GNT_HDR_W+DEST_LSB+:4];
        if (req_won != 0) req_owner <= (req_won & ~src_req_last) != 0 ? req_won : '0;
        if (evict_won != 0)
          evict_owner <= (evict_won & ~src_evict_last[CORES-1:0]) != 0 ? evict_won : '0;
        if (srsp_won != 0) srsp_owner <= (srsp_won & ~src_srsp_last) != 0 ? srsp_won : '0;
        if (bk_gntd_valid[b]) begin
          gntd_second    <= !bk_gntd_last[b];
          gntd_first_hdr <= bk_gntd_hdr[b*GNT_HDR_W+:GNT_HDR_W];
        end
      end
    end

    req_one_winner :
    assert property ($onehot0(req_won));
    evict_one_winner :
    assert property ($onehot0(evict_won));
    srsp_one_winner :
    assert property ($onehot0(srsp_won));
    req_registered :
    assert property (xb_req_valid[b] == req_won_q);
    evict_registered :
    assert property (xb_evict_valid[b] == evict_won_q);
    srsp_registered :
    assert property (xb_srsp_valid[b] == srsp_won_q);
    req_second_beat_same_source :
    assert property (req_owner != 0 && req_won != 0 |-> req_won == req_owner);
    evict_second_beat_same_source :
    assert property (evict_owner != 0 && evict_won != 0 |-> evict_won == evict_owner);
    srsp_second_beat_same_source :
    assert property (srsp_owner != 0 && srsp_won != 0 |-> srsp_won == srsp_owner);

    // bank lanes as the crossbar expects them
    snoop_has_target :
    assert property (bk_snp_valid[b] |-> bk_snp_targets[b*CORES+:CORES] != 0);
    gntd_dest_in_range :
    assert property (bk_gntd_valid[b] |-> int'(bk_gntd_hdr[b*GNT_HDR_W+DEST_LSB+:4]) < SRCS);
    gntn_dest_in_range :
    assert property (bk_gntn_valid[b] |-> int'(bk_gntn_hdr[b*GNT_HDR_W+DEST_LSB+:4]) < SRCS);
    gntd_beats_paired :
    assert property (bk_gntd_valid[b] && gntd_second |->
        bk_gntd_last[b] && bk_gntd_hdr[b*GNT_HDR_W+:GNT_HDR_W] == gntd_first_hdr);

    // response lanes and credits pass one register
    for (genvar s = 0; s < SRCS; s++) begin : gen_dest
      gntd_to_dest :
      assert property (dst_gntd_valid[s*BANKS+b] == (gntd_valid_q && gntd_dest_q == s));
      gntn_to_dest :
      assert property (dst_gntn_valid[s*BANKS+b] == (gntn_valid_q && gntn_dest_q == s));
      req_credit_forwarded :
      assert property (src_req_credit[s*BANKS+b] == req_credit_q[b*SRCS+s]);
      gntd_credit_forwarded :
      assert property (xb_gntd_credit[b*SRCS+s] == gntd_credit_q[s*BANKS+b]);
      gntn_credit_forwarded :
      assert property (xb_gntn_credit[b*SRCS+s] == gntn_credit_q[s*BANKS+b]);
    end

    for (genvar s = 0; s < CORES; s++) begin : gen_core_dest
      snoop_to_core :
      assert property (dst_snp_valid[s*BANKS+b] == (snp_valid_q && snp_targets_q[s]));
      evict_credit_forwarded :
      assert property (src_evict_credit[s*BANKS+b] == evict_credit_q[b*CORES+s]);
      snp_credit_forwarded :
      assert property (xb_snp_credit[b*CORES+s] == snp_credit_q[s*BANKS+b]);
    end
  end

endmodule

bind yl2_xbar yl2_xbar_sva u_xbar_sva (.*);
