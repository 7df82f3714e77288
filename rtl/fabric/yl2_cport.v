module yl2_cport #(
    parameter SRC = 0
) (
    clk,
    rst_n,
    init_done,
    core_req_valid,
    core_req_ready,
    core_req_opcode,
    core_req_addr,
    core_req_amo_op,
    core_req_amo_size,
    core_req_two_beats,
    core_req_data,
    core_req_mask,
    core_req_poison,
    core_req_last,
    core_evict_valid,
    core_evict_ready,
    core_evict_opcode,
    core_evict_addr,
    core_evict_amo_op,
    core_evict_amo_size,
    core_evict_two_beats,
    core_evict_data,
    core_evict_poison,
    core_evict_last,
    core_snp_valid,
    core_snp_ready,
    core_snp_opcode,
    core_snp_line,
    core_srsp_valid,
    core_srsp_ready,
    core_srsp_line,
    core_srsp_state,
    core_srsp_has_data,
    core_srsp_data,
    core_srsp_poison,
    core_srsp_last,
    core_gnt_valid,
    core_gnt_ready,
    core_gnt_line,
    core_gnt_opcode,
    core_gnt_state,
    core_gnt_has_data,
    core_gnt_error,
    core_gnt_data,
    core_gnt_poison,
    core_gnt_last,
    core_ack_valid,
    core_ack_ready,
    core_ack_line,
    cp_req_valid,
    xb_req_ready,
    cp_req_bank,
    cp_req_hdr,
    cp_req_data,
    cp_req_mask,
    cp_req_poison,
    cp_req_last,
    cp_evict_valid,
    xb_evict_ready,
    cp_evict_bank,
    cp_evict_hdr,
    cp_evict_data,
    cp_evict_poison,
    cp_evict_last,
    cp_srsp_valid,
    xb_srsp_ready,
    cp_srsp_bank,
    cp_srsp_hdr,
    cp_srsp_data,
    cp_srsp_poison,
    cp_srsp_last,
    xb_req_credit,
    xb_evict_credit,
    xb_snp_valid,
    xb_snp_hdr,
    xb_gntd_valid,
    xb_gntd_hdr,
    xb_gntd_data,
    xb_gntd_poison,
    xb_gntd_last,
    xb_gntn_valid,
    xb_gntn_hdr,
    cp_snp_credit,
    cp_gntd_credit,
    cp_gntn_credit,
    cp_train_valid,
    cp_train_addr,
    pf_req_valid,
    pf_req_addr,
    cp_pf_ready
);

  `include "yl2_defs.vh"

  localparam [YL2_SRC_W-1:0] SRC_ID = SRC;
  localparam GNTD_W = YL2_GNT_HDR_W + YL2_DATA_W + 2;
  localparam QUEUES = 2 * YL2_BANKS;
  localparam [YL2_ACK_WINDOW-1:0] WINDOW_ONE = 1;

  input clk;
  input rst_n;
  input init_done;

  // core request channel
  input core_req_valid;
  output core_req_ready;
  input [YL2_OPC_W-1:0] core_req_opcode;
  input [YL2_ADDR_W-1:0] core_req_addr;
  input [YL2_AMO_W-1:0] core_req_amo_op;
  input core_req_amo_size;
  input core_req_two_beats;
  input [YL2_DATA_W-1:0] core_req_data;
  input [YL2_STRB_W-1:0] core_req_mask;
  input core_req_poison;
  input core_req_last;

  // core evictions, split from the request channel ahead of the port
  input core_evict_valid;
  output core_evict_ready;
  input [YL2_OPC_W-1:0] core_evict_opcode;
  input [YL2_ADDR_W-1:0] core_evict_addr;
  input [YL2_AMO_W-1:0] core_evict_amo_op;
  input core_evict_amo_size;
  input core_evict_two_beats;
  input [YL2_DATA_W-1:0] core_evict_data;
  input core_evict_poison;
  input core_evict_last;

  // core snoop channel
  output core_snp_valid;
  input core_snp_ready;
  output core_snp_opcode;
  output [YL2_LINE_W-1:0] core_snp_line;

  // core snoop response channel
  input core_srsp_valid;
  output core_srsp_ready;
  input [YL2_LINE_W-1:0] core_srsp_line;
  input core_srsp_state;
  input core_srsp_has_data;
  input [YL2_DATA_W-1:0] core_srsp_data;
  input core_srsp_poison;
  input core_srsp_last;

  // core grant channel
  output core_gnt_valid;
  input core_gnt_ready;
  output [YL2_LINE_W-1:0] core_gnt_line;
  output [YL2_OPC_W-1:0] core_gnt_opcode;
  output [YL2_STATE_W-1:0] core_gnt_state;
  output core_gnt_has_data;
  output core_gnt_error;
  output [YL2_DATA_W-1:0] core_gnt_data;
  output core_gnt_poison;
  output core_gnt_last;

  // core grant acknowledge channel
  input core_ack_valid;
  output core_ack_ready;
  input [YL2_LINE_W-1:0] core_ack_line;

  // crossbar request side
  output cp_req_valid;
  input xb_req_ready;
  output [YL2_BANK_W-1:0] cp_req_bank;
  output [YL2_REQ_HDR_W-1:0] cp_req_hdr;
  output [YL2_DATA_W-1:0] cp_req_data;
  output [YL2_STRB_W-1:0] cp_req_mask;
  output cp_req_poison;
  output cp_req_last;
  output cp_evict_valid;
  input xb_evict_ready;
  output [YL2_BANK_W-1:0] cp_evict_bank;
  output [YL2_REQ_HDR_W-1:0] cp_evict_hdr;
  output [YL2_DATA_W-1:0] cp_evict_data;
  output cp_evict_poison;
  output cp_evict_last;
  output cp_srsp_valid;
  input xb_srsp_ready;
  output [YL2_BANK_W-1:0] cp_srsp_bank;
  output [YL2_RSP_HDR_W-1:0] cp_srsp_hdr;
  output [YL2_DATA_W-1:0] cp_srsp_data;
  output cp_srsp_poison;
  output cp_srsp_last;
  input [YL2_BANKS-1:0] xb_req_credit;
  input [YL2_BANKS-1:0] xb_evict_credit;

  // crossbar response side, one lane of each kind per bank
  input [YL2_BANKS-1:0] xb_snp_valid;
  input [YL2_BANKS*YL2_SNP_HDR_W-1:0] xb_snp_hdr;
  input [YL2_BANKS-1:0] xb_gntd_valid;
  input [YL2_BANKS*YL2_GNT_HDR_W-1:0] xb_gntd_hdr;
  input [YL2_BANKS*YL2_DATA_W-1:0] xb_gntd_data;
  input [YL2_BANKS-1:0] xb_gntd_poison;
  input [YL2_BANKS-1:0] xb_gntd_last;
  input [YL2_BANKS-1:0] xb_gntn_valid;
  input [YL2_BANKS*YL2_GNT_HDR_W-1:0] xb_gntn_hdr;
  output [YL2_BANKS-1:0] cp_snp_credit;
  output [YL2_BANKS-1:0] cp_gntd_credit;
  output [YL2_BANKS-1:0] cp_gntn_credit;

  // prefetcher
  output cp_train_valid;
  output [YL2_ADDR_W-1:0] cp_train_addr;
  input pf_req_valid;
  input [YL2_ADDR_W-1:0] pf_req_addr;
  output cp_pf_ready;

  wire [YL2_BANKS-1:0] req_avail;
  wire [YL2_BANKS-1:0] evict_avail;
  wire [YL2_BANKS-1:0] req_take;
  wire [YL2_BANKS-1:0] evict_take;

  wire [QUEUES-1:0] head_valid;
  wire [QUEUES-1:0] head_se;
  wire [QUEUES*YL2_GNT_HDR_W-1:0] head_hdr;
  wire [YL2_BANKS*YL2_DATA_W-1:0] head_data;
  wire [YL2_BANKS-1:0] head_poison;
  wire [YL2_BANKS-1:0] head_last;

  wire [YL2_BANKS-1:0] snp_head_valid;
  wire [YL2_BANKS*YL2_SNP_HDR_W-1:0] snp_head_hdr;
  wire [YL2_BANKS-1:0] snp_blocked;
  wire [YL2_BANKS-1:0] window_hit;

  reg [YL2_ACK_WINDOW-1:0] window_valid_q;
  reg [YL2_LINE_W-1:0] window_line_q[0:YL2_ACK_WINDOW-1];
  wire window_full = &window_valid_q;

  // request lane
  wire [YL2_BANK_W-1:0] req_bank = core_req_addr[YL2_OFFSET_W+:YL2_BANK_W];
  reg req_first_q;

  // only the first beat of a message needs a credit
  wire req_credit_ok = !req_first_q || req_avail[req_bank];
  wire req_transfer = core_req_valid && core_req_ready;

  // prefetch on the request lane, offered only while no demand request waits
  wire [YL2_BANK_W-1:0] pf_bank = pf_req_addr[YL2_OFFSET_W+:YL2_BANK_W];
  wire [YL2_LINE_W-1:0] pf_line = pf_req_addr[YL2_ADDR_W-1:YL2_OFFSET_W];

  // A prefetch the crossbar does not take at once is withdrawn, so a demand request arriving
  // next never waits behind it. The crossbar allows this for prefetches only.
  wire pf_on_lane = init_done && pf_req_valid && req_first_q && !core_req_valid && req_avail[pf_bank];

  assign cp_pf_ready = pf_on_lane && xb_req_ready;

  assign cp_req_valid = pf_on_lane || (init_done && core_req_valid && req_credit_ok);
  assign core_req_ready = init_done && req_credit_ok && xb_req_ready && !pf_on_lane;

  // eviction lane, never behind a request
  wire [YL2_BANK_W-1:0] evict_bank = core_evict_addr[YL2_OFFSET_W+:YL2_BANK_W];
  reg evict_first_q;
  wire evict_credit_ok = !evict_first_q || evict_avail[evict_bank];
  wire evict_transfer = core_evict_valid && core_evict_ready;

  assign cp_evict_valid = init_done && core_evict_valid && evict_credit_ok;
  assign core_evict_ready = init_done && evict_credit_ok && xb_evict_ready;

  // training on accepted reads
  assign cp_train_valid = req_transfer && req_first_q &&
      ((core_req_opcode == YL2_OPC_READ_SHARED) || (core_req_opcode == YL2_OPC_READ_UNIQUE));
  assign cp_train_addr = core_req_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_first_q   <= 1'b1;
      evict_first_q <= 1'b1;
    end else begin
      if (req_transfer) req_first_q <= core_req_last;
      if (evict_transfer) evict_first_q <= core_evict_last;
    end
  end

  wire [YL2_REQ_HDR_W-1:0] req_hdr;
  assign req_hdr[YL2_REQ_ADDR_LSB+:YL2_ADDR_W] = core_req_addr;
  assign req_hdr[YL2_REQ_OPC_LSB+:YL2_OPC_W] = core_req_opcode;
  assign req_hdr[YL2_REQ_AMO_LSB+:YL2_AMO_W] = core_req_amo_op;
  assign req_hdr[YL2_REQ_SIZE64_BIT] = core_req_amo_size;
  assign req_hdr[YL2_REQ_TWO_BEATS_BIT] = core_req_two_beats;
  assign req_hdr[YL2_REQ_SRC_LSB+:YL2_SRC_W] = SRC_ID;

  wire [YL2_REQ_HDR_W-1:0] pf_hdr;
  assign pf_hdr[YL2_REQ_ADDR_LSB+:YL2_ADDR_W] = {pf_line, {YL2_OFFSET_W{1'b0}}};
  assign pf_hdr[YL2_REQ_OPC_LSB+:YL2_OPC_W] = YL2_OPC_PREFETCH;
  assign pf_hdr[YL2_REQ_AMO_LSB+:YL2_AMO_W] = {YL2_AMO_W{1'b0}};
  assign pf_hdr[YL2_REQ_SIZE64_BIT] = 1'b0;
  assign pf_hdr[YL2_REQ_TWO_BEATS_BIT] = 1'b0;
  assign pf_hdr[YL2_REQ_SRC_LSB+:YL2_SRC_W] = SRC_ID;

  assign cp_req_bank = pf_on_lane ? pf_line[YL2_BANK_W-1:0] : req_bank;
  assign cp_req_hdr = pf_on_lane ? pf_hdr : req_hdr;
  assign cp_req_data = pf_on_lane ? {YL2_DATA_W{1'b0}} : core_req_data;
  assign cp_req_mask = pf_on_lane ? {YL2_STRB_W{1'b0}} : core_req_mask;
  assign cp_req_poison = !pf_on_lane && core_req_poison;
  assign cp_req_last = pf_on_lane || core_req_last;

  wire [YL2_REQ_HDR_W-1:0] evict_hdr;
  assign evict_hdr[YL2_REQ_ADDR_LSB+:YL2_ADDR_W] = core_evict_addr;
  assign evict_hdr[YL2_REQ_OPC_LSB+:YL2_OPC_W] = core_evict_opcode;
  assign evict_hdr[YL2_REQ_AMO_LSB+:YL2_AMO_W] = core_evict_amo_op;
  assign evict_hdr[YL2_REQ_SIZE64_BIT] = core_evict_amo_size;
  assign evict_hdr[YL2_REQ_TWO_BEATS_BIT] = core_evict_two_beats;
  assign evict_hdr[YL2_REQ_SRC_LSB+:YL2_SRC_W] = SRC_ID;

  assign cp_evict_bank = evict_bank;
  assign cp_evict_hdr = evict_hdr;
  assign cp_evict_data = core_evict_data;
  assign cp_evict_poison = core_evict_poison;
  assign cp_evict_last = core_evict_last;

  // snoop response lane, no credit
  assign cp_srsp_valid = init_done && core_srsp_valid;
  assign core_srsp_ready = init_done && xb_srsp_ready;
  assign cp_srsp_bank = core_srsp_line[YL2_BANK_W-1:0];
  assign cp_srsp_hdr[YL2_RSP_LINE_LSB+:YL2_LINE_W] = core_srsp_line;
  assign cp_srsp_hdr[YL2_RSP_STATE_BIT] = core_srsp_state;
  assign cp_srsp_hdr[YL2_RSP_DATA_BIT] = core_srsp_has_data;
  assign cp_srsp_hdr[YL2_RSP_SRC_LSB+:YL2_CORE_W] = SRC_ID[YL2_CORE_W-1:0];
  assign cp_srsp_data = core_srsp_data;
  assign cp_srsp_poison = core_srsp_poison;
  assign cp_srsp_last = core_srsp_last;

  // grant merge state
  wire [QUEUES-1:0] gnt_blocked;
  wire [QUEUES-1:0] gnt_request;
  wire [QUEUES-1:0] gnt_arb_grant;
  reg gnt_force_q;
  reg [QUEUES-1:0] gnt_force_select_q;
  reg gnt_mid_q;
  wire [QUEUES-1:0] gnt_select = gnt_force_q ? gnt_force_select_q : gnt_arb_grant;
  wire gnt_transfer = core_gnt_valid && core_gnt_ready;
  wire gnt_first = gnt_transfer && !gnt_mid_q;
  wire gnt_mid_next = gnt_transfer ? !core_gnt_last : gnt_mid_q;
  wire gnt_se = |(gnt_select & head_se);

  // snoop merge state
  wire [YL2_BANKS-1:0] snp_request = snp_head_valid & ~snp_blocked;
  wire [YL2_BANKS-1:0] snp_arb_grant;
  reg snp_force_q;
  reg [YL2_BANKS-1:0] snp_force_select_q;
  wire [YL2_BANKS-1:0] snp_select = snp_force_q ? snp_force_select_q : snp_arb_grant;
  wire snp_transfer = core_snp_valid && core_snp_ready;

  genvar b;
  genvar w;
  generate
    for (b = 0; b < YL2_BANKS; b = b + 1) begin : gen_bank
      localparam [YL2_BANK_W-1:0] BANK_ID = b;

      wire [YL2_GNT_HDR_W-1:0] gntd_in_hdr = xb_gntd_hdr[b*YL2_GNT_HDR_W+:YL2_GNT_HDR_W];
      wire [YL2_GNT_HDR_W-1:0] gntn_in_hdr = xb_gntn_hdr[b*YL2_GNT_HDR_W+:YL2_GNT_HDR_W];
      wire [YL2_STATE_W-1:0] gntd_in_state = gntd_in_hdr[YL2_GNT_STATE_LSB+:YL2_STATE_W];
      wire [YL2_STATE_W-1:0] gntn_in_state = gntn_in_hdr[YL2_GNT_STATE_LSB+:YL2_STATE_W];
      wire [GNTD_W-1:0] gntd_out;
      wire [YL2_GNT_HDR_W-1:0] gntn_out;
      wire [YL2_STATE_W-1:0] gntd_out_state;
      wire [YL2_STATE_W-1:0] gntn_out_state;
      wire [YL2_LINE_W-1:0] snp_line = snp_head_hdr[b*YL2_SNP_HDR_W+YL2_SNP_LINE_LSB+:YL2_LINE_W];
      wire gntd_pop = gnt_transfer && gnt_select[b];
      wire gntn_pop = gnt_transfer && gnt_select[YL2_BANKS+b];
      wire snp_pop = snp_transfer && snp_select[b];
      wire gntd_record_hit;
      wire gntn_record_hit;

      // credits held for the bank
      assign req_take[b] = (req_transfer && req_first_q && (req_bank == BANK_ID)) ||
          (cp_pf_ready && (pf_bank == BANK_ID));
      assign evict_take[b] = evict_transfer && evict_first_q && (evict_bank == BANK_ID);

      yl2_credit #(
          .MAX(YL2_REQ_SLOTS)
      ) u_req_credit (
          .clk  (clk),
          .rst_n(rst_n),
          .take (req_take[b]),
          .give (xb_req_credit[b]),
          .avail(req_avail[b]),
          .count()
      );

      yl2_credit #(
          .MAX(YL2_EVICT_SLOTS)
      ) u_evict_credit (
          .clk  (clk),
          .rst_n(rst_n),
          .take (evict_take[b]),
          .give (xb_evict_credit[b]),
          .avail(evict_avail[b]),
          .count()
      );

      // grant buffers, counted by the bank
      yl2_fifo #(
          .WIDTH(GNTD_W),
          .DEPTH(YL2_BEATS * YL2_GNTD_SLOTS)
      ) u_gntd_buf (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(xb_gntd_valid[b]),
          .in_ready(),
          .in_data({
            gntd_in_hdr, xb_gntd_data[b*YL2_DATA_W+:YL2_DATA_W], xb_gntd_poison[b], xb_gntd_last[b]
          }),
          .out_valid(head_valid[b]),
          .out_ready(gntd_pop),
          .out_data(gntd_out),
          .count()
      );

      yl2_fifo #(
          .WIDTH(YL2_GNT_HDR_W),
          .DEPTH(YL2_GNTN_SLOTS)
      ) u_gntn_buf (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (xb_gntn_valid[b]),
          .in_ready (),
          .in_data  (gntn_in_hdr),
          .out_valid(head_valid[YL2_BANKS+b]),
          .out_ready(gntn_pop),
          .out_data (gntn_out),
          .count    ()
      );

      assign {head_hdr[b*YL2_GNT_HDR_W+:YL2_GNT_HDR_W],
              head_data[b*YL2_DATA_W+:YL2_DATA_W],
              head_poison[b],
              head_last[b]} = gntd_out;
      assign head_hdr[(YL2_BANKS+b)*YL2_GNT_HDR_W+:YL2_GNT_HDR_W] = gntn_out;
      assign gntd_out_state = gntd_out[GNTD_W-YL2_GNT_HDR_W+YL2_GNT_STATE_LSB+:YL2_STATE_W];
      assign gntn_out_state = gntn_out[YL2_GNT_STATE_LSB+:YL2_STATE_W];
      assign head_se[b] = (gntd_out_state == YL2_STATE_S) || (gntd_out_state == YL2_STATE_E);
      assign head_se[YL2_BANKS+b] = (gntn_out_state == YL2_STATE_S) ||
          (gntn_out_state == YL2_STATE_E);

      // lines of S and E grants waiting in the buffers
      yl2_cport_rec #(
          .DEPTH (YL2_GNTD_SLOTS),
          .LINE_W(YL2_LINE_W)
      ) u_gntd_rec (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (xb_gntd_valid[b] && !xb_gntd_last[b]),
          .push_live ((gntd_in_state == YL2_STATE_S) || (gntd_in_state == YL2_STATE_E)),
          .push_line (gntd_in_hdr[YL2_GNT_LINE_LSB+:YL2_LINE_W]),
          .pop       (gntd_pop && !gnt_mid_q),
          .probe_line(snp_line),
          .probe_hit (gntd_record_hit)
      );

      yl2_cport_rec #(
          .DEPTH (YL2_GNTN_SLOTS),
          .LINE_W(YL2_LINE_W)
      ) u_gntn_rec (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (xb_gntn_valid[b]),
          .push_live ((gntn_in_state == YL2_STATE_S) || (gntn_in_state == YL2_STATE_E)),
          .push_line (gntn_in_hdr[YL2_GNT_LINE_LSB+:YL2_LINE_W]),
          .pop       (gntn_pop),
          .probe_line(snp_line),
          .probe_hit (gntn_record_hit)
      );

      // snoop buffer, counted by the bank
      yl2_fifo #(
          .WIDTH(YL2_SNP_HDR_W),
          .DEPTH(YL2_SNP_SLOTS)
      ) u_snp_buf (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (xb_snp_valid[b]),
          .in_ready (),
          .in_data  (xb_snp_hdr[b*YL2_SNP_HDR_W+:YL2_SNP_HDR_W]),
          .out_valid(snp_head_valid[b]),
          .out_ready(snp_pop),
          .out_data (snp_head_hdr[b*YL2_SNP_HDR_W+:YL2_SNP_HDR_W]),
          .count    ()
      );

      // a snoop waits behind every unacknowledged S or E grant of its line
      wire [YL2_ACK_WINDOW-1:0] window_match;
      for (w = 0; w < YL2_ACK_WINDOW; w = w + 1) begin : gen_window_match
        assign window_match[w] = window_valid_q[w] && (window_line_q[w] == snp_line);
      end
      assign window_hit[b] = |window_match;
      assign snp_blocked[b] = gntd_record_hit || gntn_record_hit || window_hit[b];

      assign cp_gntd_credit[b] = gntd_pop && head_last[b];
      assign cp_gntn_credit[b] = gntn_pop;
      assign cp_snp_credit[b] = snp_pop;
    end
  endgenerate

  // grant merge, a full window stops only grants of S and E
  assign gnt_blocked = window_full ? head_se : {QUEUES{1'b0}};
  assign gnt_request = head_valid & ~gnt_blocked;

  yl2_rr_arb #(
      .N(QUEUES)
  ) u_gnt_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (gnt_request),
      .advance    (core_gnt_valid && !gnt_force_q),
      .grant      (gnt_arb_grant),
      .grant_valid(),
      .grant_idx  ()
  );

  // the choice stays until the whole message has gone
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_force_q        <= 1'b0;
      gnt_force_select_q <= {QUEUES{1'b0}};
      gnt_mid_q          <= 1'b0;
    end else begin
      gnt_mid_q   <= gnt_mid_next;
      gnt_force_q <= gnt_mid_next || (core_gnt_valid && !core_gnt_ready);
      if (!gnt_force_q) gnt_force_select_q <= gnt_arb_grant;
    end
  end

  reg [YL2_GNT_HDR_W-1:0] gnt_hdr;
  reg [YL2_DATA_W-1:0] gnt_data;
  reg gnt_poison;
  reg gnt_last;
  integer q;
  always @(*) begin
    gnt_hdr    = {YL2_GNT_HDR_W{1'b0}};
    gnt_data   = {YL2_DATA_W{1'b0}};
    gnt_poison = 1'b0;
    gnt_last   = |gnt_select[QUEUES-1:YL2_BANKS];
    for (q = 0; q < QUEUES; q = q + 1) begin
      gnt_hdr = gnt_hdr | ({YL2_GNT_HDR_W{gnt_select[q]}} & head_hdr[q*YL2_GNT_HDR_W+:YL2_GNT_HDR_W]);
    end
    for (q = 0; q < YL2_BANKS; q = q + 1) begin
      gnt_data   = gnt_data | ({YL2_DATA_W{gnt_select[q]}} & head_data[q*YL2_DATA_W+:YL2_DATA_W]);
      gnt_poison = gnt_poison | (gnt_select[q] && head_poison[q]);
      gnt_last   = gnt_last | (gnt_select[q] && head_last[q]);
    end
  end

  assign core_gnt_valid = |(gnt_select & head_valid);
  assign core_gnt_line = gnt_hdr[YL2_GNT_LINE_LSB+:YL2_LINE_W];
  assign core_gnt_opcode = gnt_hdr[YL2_GNT_OPC_LSB+:YL2_OPC_W];
  assign core_gnt_state = gnt_hdr[YL2_GNT_STATE_LSB+:YL2_STATE_W];
  assign core_gnt_error = gnt_hdr[YL2_GNT_ERROR_BIT];
  assign core_gnt_has_data = |gnt_select[YL2_BANKS-1:0];
  assign core_gnt_data = gnt_data;
  assign core_gnt_poison = gnt_poison;
  assign core_gnt_last = gnt_last;

  // acknowledge window
  wire [YL2_ACK_WINDOW-1:0] window_free = ~window_valid_q;
  wire [YL2_ACK_WINDOW-1:0] window_alloc = window_free & (~window_free + WINDOW_ONE);
  wire [YL2_ACK_WINDOW-1:0] ack_match;
  wire [YL2_ACK_WINDOW-1:0] ack_clear = ack_match & (~ack_match + WINDOW_ONE);
  wire window_take = gnt_first && gnt_se;
  wire ack_transfer = core_ack_valid && core_ack_ready;

  assign core_ack_ready = init_done;

  generate
    for (w = 0; w < YL2_ACK_WINDOW; w = w + 1) begin : gen_window
      assign ack_match[w] = window_valid_q[w] && (window_line_q[w] == core_ack_line);

      always @(posedge clk) begin
        if (window_take && window_alloc[w]) window_line_q[w] <= core_gnt_line;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_valid_q[w] <= 1'b0;
        end else if (window_take && window_alloc[w]) begin
          window_valid_q[w] <= 1'b1;
        end else if (ack_transfer && ack_clear[w]) begin
          window_valid_q[w] <= 1'b0;
        end
      end
    end
  endgenerate

  // snoop merge
  yl2_rr_arb #(
      .N(YL2_BANKS)
  ) u_snp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (snp_request),
      .advance    (core_snp_valid && !snp_force_q),
      .grant      (snp_arb_grant),
      .grant_valid(),
      .grant_idx  ()
  );

  // a snoop already on the channel stays there even if a later grant of its line arrives,
  // because valid may not drop before the transfer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_force_q        <= 1'b0;
      snp_force_select_q <= {YL2_BANKS{1'b0}};
    end else begin
      snp_force_q <= core_snp_valid && !core_snp_ready;
      if (!snp_force_q) snp_force_select_q <= snp_arb_grant;
    end
  end

  reg [YL2_SNP_HDR_W-1:0] snp_hdr;
  integer k;
  always @(*) begin
    snp_hdr = {YL2_SNP_HDR_W{1'b0}};
    for (k = 0; k < YL2_BANKS; k = k + 1) begin
      snp_hdr = snp_hdr | ({YL2_SNP_HDR_W{snp_select[k]}} & snp_head_hdr[k*YL2_SNP_HDR_W+:YL2_SNP_HDR_W]);
    end
  end

  assign core_snp_valid  = |(snp_select & snp_head_valid);
  assign core_snp_opcode = snp_hdr[YL2_SNP_OPC_BIT];
  assign core_snp_line   = snp_hdr[YL2_SNP_LINE_LSB+:YL2_LINE_W];

  // prefetches are line aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire pf_offset_unused = &{1'b0, pf_req_addr[YL2_OFFSET_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
