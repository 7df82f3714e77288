`ifndef SOURCE
`define SOURCE 0
`endif

module yl2_xbar_credit_formal (
    input clk,
    input rst_n,

    // core port of the source checked
    input core_req_valid,
    input [3:0] core_req_opcode,
    input [47:0] core_req_addr,
    input core_req_two_beats,
    input core_req_last,
    input pf_req_valid,
    input [47:0] pf_req_addr,
    input core_snp_ready,
    input core_gnt_ready,
    input core_ack_valid,
    input [41:0] core_ack_line,
    input core_evict_valid,
    input [3:0] core_evict_opcode,
    input [47:0] core_evict_addr,
    input core_evict_two_beats,
    input core_evict_last,

    // I/O issue stage, when it is the source checked
    input rq_valid,
    input [41:0] rq_line,
    input [3:0] rq_slot,
    input wq_valid,
    input [41:0] wq_line,
    input [63:0] wq_mask,
    input [2:0] wq_txn,
    input gd_valid,
    input [41:0] gd_line,
    input gd_beat,
    input gd_last,
    input gn_valid,
    input [41:0] gn_line,

    // the other sources, which ignore their credits
    input [8:0] other_req_valid,
    input [17:0] other_req_bank,
    input [8:0] other_req_last,
    input [7:0] other_evict_valid,
    input [15:0] other_evict_bank,
    input [7:0] other_evict_last,

    // bank models
    input [3:0] req_free,
    input [3:0] evict_free,
    input [3:0] snp_go,
    input [3:0] snp_opcode,
    input [159:0] snp_line_high,
    input [3:0] gntd_go,
    input [15:0] gntd_dest,
    input [7:0] gntd_state,
    input [159:0] gntd_line_high,
    input [3:0] gntn_go,
    input [15:0] gntn_dest,
    input [7:0] gntn_state,
    input [159:0] gntn_line_high
);

  `include "yl2_defs.vh"

  localparam SOURCE = `SOURCE;
  localparam [3:0] SOURCE_ID = SOURCE;
  localparam CORE = SOURCE < YL2_CORES ? SOURCE : 0;
  localparam [7:0] CORE_BIT = SOURCE < YL2_CORES ? 8'd1 << CORE : 8'd0;

  // grant data buffer of the core port, in lines and beats
  localparam [3:0] GNTD_LINES = YL2_GNTD_SLOTS;
  localparam [3:0] GNTD_BEATS = YL2_BEATS * YL2_GNTD_SLOTS;
  localparam GNTD_PTR_W = $clog2(YL2_BEATS * YL2_GNTD_SLOTS);
  localparam GNTD_COUNT_W = $clog2(YL2_GNTD_SLOTS + 1);

  reg first_cycle = 1'b1;
  always @(posedge clk) first_cycle <= 1'b0;
  always @(*) begin
    if (first_cycle) assume (!rst_n);
    else assume (rst_n);
  end

  // core request channel is held until taken, both beats to one line
  reg req_wait_q;
  reg req_second_q;
  reg [3:0] req_opcode_q;
  reg [47:0] req_addr_q;
  reg req_two_beats_q;
  reg req_last_q;
  wire core_req_ready;
  wire core_req_transfer = core_req_valid && core_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q   <= 1'b0;
      req_second_q <= 1'b0;
    end else begin
      req_wait_q <= core_req_valid && !core_req_ready;
      if (core_req_transfer) req_second_q <= !core_req_last;
    end
  end

  always @(posedge clk) begin
    if (core_req_valid) begin
      req_opcode_q    <= core_req_opcode;
      req_addr_q      <= core_req_addr;
      req_two_beats_q <= core_req_two_beats;
      req_last_q      <= core_req_last;
    end
  end

  always @(*) begin
    if (!first_cycle && req_wait_q) begin
      assume (core_req_valid);
      assume (core_req_opcode == req_opcode_q && core_req_addr == req_addr_q &&
              core_req_two_beats == req_two_beats_q && core_req_last == req_last_q);
    end
    if (!first_cycle && req_second_q && core_req_valid) begin
      assume (core_req_opcode == req_opcode_q && core_req_addr == req_addr_q && core_req_last);
    end
    if (!req_second_q) assume (core_req_last == !core_req_two_beats);
  end

  // eviction channel, the same rules
  reg evict_wait_q;
  reg evict_second_q;
  reg [3:0] evict_opcode_q;
  reg [47:0] evict_addr_q;
  reg evict_two_beats_q;
  reg evict_last_q;
  wire core_evict_ready;
  wire core_evict_transfer = core_evict_valid && core_evict_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_wait_q   <= 1'b0;
      evict_second_q <= 1'b0;
    end else begin
      evict_wait_q <= core_evict_valid && !core_evict_ready;
      if (core_evict_transfer) evict_second_q <= !core_evict_last;
    end
  end

  always @(posedge clk) begin
    if (core_evict_valid) begin
      evict_opcode_q    <= core_evict_opcode;
      evict_addr_q      <= core_evict_addr;
      evict_two_beats_q <= core_evict_two_beats;
      evict_last_q      <= core_evict_last;
    end
  end

  always @(*) begin
    if (!first_cycle && evict_wait_q) begin
      assume (core_evict_valid);
      assume (core_evict_opcode == evict_opcode_q && core_evict_addr == evict_addr_q &&
              core_evict_two_beats == evict_two_beats_q && core_evict_last == evict_last_q);
    end
    if (!first_cycle && evict_second_q && core_evict_valid) begin
      assume (core_evict_opcode == evict_opcode_q && core_evict_addr == evict_addr_q && core_evict_last);
    end
    if (!evict_second_q) assume (core_evict_last == !core_evict_two_beats);
  end

`ifdef RESPONSE_SIDE
  always @(*) assume (core_ack_line < 42'd8);
`endif

  // crossbar and the port checked
  wire [8:0] src_req_valid;
  wire [8:0] src_req_ready;
  wire [17:0] src_req_bank;
  wire [557:0] src_req_hdr;
  wire [8:0] src_req_last;
  wire [35:0] src_req_credit;
  wire [7:0] src_evict_valid;
  wire [7:0] src_evict_ready;
  wire [15:0] src_evict_bank;
  wire [495:0] src_evict_hdr;
  wire [7:0] src_evict_last;
  wire [31:0] src_evict_credit;
  wire [31:0] dst_snp_credit;
  wire [35:0] dst_gntd_credit;
  wire [35:0] dst_gntn_credit;
  wire [31:0] dst_snp_valid;
  wire [171:0] dst_snp_hdr;
  wire [35:0] dst_gntd_valid;
  wire [211:0] dst_gntd_hdr;
  wire [3:0] dst_gntd_last;
  wire [35:0] dst_gntn_valid;
  wire [211:0] dst_gntn_hdr;
  wire [3:0] xb_req_valid;
  wire [247:0] xb_req_hdr;
  wire [3:0] xb_req_last;
  wire [3:0] xb_evict_valid;
  wire [247:0] xb_evict_hdr;
  wire [3:0] xb_evict_last;
  wire [31:0] xb_snp_credit;
  wire [35:0] xb_gntd_credit;
  wire [35:0] xb_gntn_credit;
  wire [35:0] bk_req_credit;
  wire [31:0] bk_evict_credit;
  wire [3:0] bk_snp_valid;
  wire [31:0] bk_snp_targets;
  wire [171:0] bk_snp_hdr;
  wire [3:0] bk_gntd_valid;
  wire [211:0] bk_gntd_hdr;
  wire [3:0] bk_gntd_last;
  wire [3:0] bk_gntn_valid;
  wire [211:0] bk_gntn_hdr;

  wire cp_req_valid;
  wire [1:0] cp_req_bank;
  wire [61:0] cp_req_hdr;
  wire cp_req_last;
  wire cp_evict_valid;
  wire [1:0] cp_evict_bank;
  wire [61:0] cp_evict_hdr;
  wire cp_evict_last;
  wire cp_pf_ready;
  wire [3:0] cp_snp_credit;
  wire [3:0] cp_gntd_credit;
  wire [3:0] cp_gntn_credit;

  genvar s;
  genvar b;

  // the source checked drives its own lane inputs, the others name themselves in the header
  generate
    for (s = 0; s < YL2_SRCS; s = s + 1) begin : gen_req_source
      localparam [3:0] SRC_ID = s;
      if (s == SOURCE) begin : gen_checked
        assign src_req_valid[s] = cp_req_valid;
        assign src_req_bank[2*s+:2] = cp_req_bank;
        assign src_req_last[s] = cp_req_last;
        assign src_req_hdr[s*62+:62] = cp_req_hdr;
      end else begin : gen_other
        assign src_req_valid[s] = other_req_valid[s];
        assign src_req_bank[2*s+:2] = other_req_bank[2*s+:2];
        assign src_req_last[s] = other_req_last[s];
        assign src_req_hdr[s*62+:62] = {SRC_ID, 58'd0};
      end
    end
    for (s = 0; s < YL2_CORES; s = s + 1) begin : gen_evict_source
      localparam [3:0] SRC_ID = s;
      if (s == SOURCE) begin : gen_checked
        assign src_evict_valid[s] = cp_evict_valid;
        assign src_evict_bank[2*s+:2] = cp_evict_bank;
        assign src_evict_last[s] = cp_evict_last;
        assign src_evict_hdr[s*62+:62] = cp_evict_hdr;
      end else begin : gen_other
        assign src_evict_valid[s] = other_evict_valid[s];
        assign src_evict_bank[2*s+:2] = other_evict_bank[2*s+:2];
        assign src_evict_last[s] = other_evict_last[s];
        assign src_evict_hdr[s*62+:62] = {SRC_ID, 58'd0};
      end
    end

    // only the source checked has buffers, the other destinations return nothing
    for (s = 0; s < YL2_SRCS; s = s + 1) begin : gen_dest_credit
      if (s < YL2_CORES) begin : gen_core
        assign dst_snp_credit[s*4+:4] = s == SOURCE ? cp_snp_credit : 4'd0;
      end
      assign dst_gntd_credit[s*4+:4] = s == SOURCE ? cp_gntd_credit : 4'd0;
      assign dst_gntn_credit[s*4+:4] = s == SOURCE ? cp_gntn_credit : 4'd0;
    end
  endgenerate

  yl2_xbar u_xbar (
      .clk             (clk),
      .rst_n           (rst_n),
      .src_req_valid   (src_req_valid),
      .src_req_ready   (src_req_ready),
      .src_req_bank    (src_req_bank),
      .src_req_hdr     (src_req_hdr),
      .src_req_data    ({9 * 256{1'b0}}),
      .src_req_mask    ({9 * 32{1'b0}}),
      .src_req_poison  (9'd0),
      .src_req_last    (src_req_last),
      .src_req_credit  (src_req_credit),
      .src_evict_valid (src_evict_valid),
      .src_evict_ready (src_evict_ready),
      .src_evict_bank  (src_evict_bank),
      .src_evict_hdr   (src_evict_hdr),
      .src_evict_data  ({8 * 256{1'b0}}),
      .src_evict_poison(8'd0),
      .src_evict_last  (src_evict_last),
      .src_evict_credit(src_evict_credit),
      .src_srsp_valid  (8'd0),
      .src_srsp_ready  (),
      .src_srsp_bank   (16'd0),
      .src_srsp_hdr    ({8 * 47{1'b0}}),
      .src_srsp_data   ({8 * 256{1'b0}}),
      .src_srsp_poison (8'd0),
      .src_srsp_last   (8'd0),
      .dst_snp_credit  (dst_snp_credit),
      .dst_gntd_credit (dst_gntd_credit),
      .dst_gntn_credit (dst_gntn_credit),
      .dst_snp_valid   (dst_snp_valid),
      .dst_snp_hdr     (dst_snp_hdr),
      .dst_gntd_valid  (dst_gntd_valid),
      .dst_gntd_hdr    (dst_gntd_hdr),
      .dst_gntd_data   (),
      .dst_gntd_poison (),
      .dst_gntd_last   (dst_gntd_last),
      .dst_gntn_valid  (dst_gntn_valid),
      .dst_gntn_hdr    (dst_gntn_hdr),
      .xb_req_valid    (xb_req_valid),
      .xb_req_hdr      (xb_req_hdr),
      .xb_req_data     (),
      .xb_req_mask     (),
      .xb_req_poison   (),
      .xb_req_last     (xb_req_last),
      .xb_evict_valid  (xb_evict_valid),
      .xb_evict_hdr    (xb_evict_hdr),
      .xb_evict_data   (),
      .xb_evict_poison (),
      .xb_evict_last   (xb_evict_last),
      .xb_srsp_valid   (),
      .xb_srsp_hdr     (),
      .xb_srsp_data    (),
      .xb_srsp_poison  (),
      .xb_srsp_last    (),
      .xb_snp_credit   (xb_snp_credit),
      .xb_gntd_credit  (xb_gntd_credit),
      .xb_gntn_credit  (xb_gntn_credit),
      .bk_req_credit   (bk_req_credit),
      .bk_evict_credit (bk_evict_credit),
      .bk_snp_valid    (bk_snp_valid),
      .bk_snp_targets  (bk_snp_targets),
      .bk_snp_hdr      (bk_snp_hdr),
      .bk_gntd_valid   (bk_gntd_valid),
      .bk_gntd_hdr     (bk_gntd_hdr),
      .bk_gntd_data    ({4 * 256{1'b0}}),
      .bk_gntd_poison  (4'd0),
      .bk_gntd_last    (bk_gntd_last),
      .bk_gntn_valid   (bk_gntn_valid),
      .bk_gntn_hdr     (bk_gntn_hdr)
  );

`ifdef IO_PORT
  assign core_req_ready = 1'b0;
  assign core_evict_ready = 1'b0;
  wire core_snp_valid = 1'b0;
  wire [41:0] core_snp_line = 42'd0;
  wire core_gnt_valid = 1'b0;
  wire [41:0] core_gnt_line = 42'd0;
  wire core_gnt_has_data = 1'b0;
  wire core_gnt_last = 1'b0;

  assign cp_evict_valid = 1'b0;
  assign cp_evict_bank = 2'd0;
  assign cp_evict_hdr = 62'd0;
  assign cp_evict_last = 1'b1;
  assign cp_snp_credit = 4'd0;
  assign cp_gntd_credit = 4'd0;
  assign cp_gntn_credit = 4'd0;

  yl2_iop_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .rq_valid     (rq_valid),
      .rq_ready     (),
      .rq_line      (rq_line),
      .rq_slot      (rq_slot),
      .wq_valid     (wq_valid),
      .wq_ready     (),
      .wq_line      (wq_line),
      .wq_data      (512'd0),
      .wq_mask      (wq_mask),
      .wq_txn       (wq_txn),
      .io_req_valid (cp_req_valid),
      .xb_req_ready (src_req_ready[SOURCE]),
      .io_req_bank  (cp_req_bank),
      .io_req_hdr   (cp_req_hdr),
      .io_req_data  (),
      .io_req_mask  (),
      .io_req_poison(),
      .io_req_last  (cp_req_last),
      .xb_req_credit(src_req_credit[SOURCE*4+:4]),
      .gd_valid     (gd_valid),
      .gd_line      (gd_line),
      .gd_data      (256'd0),
      .gd_poison    (1'b0),
      .gd_error     (1'b0),
      .gd_beat      (gd_beat),
      .gd_last      (gd_last),
      .gn_valid     (gn_valid),
      .gn_line      (gn_line),
      .gn_error     (1'b0),
      .fill_valid   (),
      .fill_slot    (),
      .fill_beat    (),
      .fill_data    (),
      .fill_poison  (),
      .fill_error   (),
      .fail_valid   (),
      .fail_slot    (),
      .done_valid   (),
      .done_txn     (),
      .done_error   ()
  );
`else
  wire core_snp_valid;
  wire [41:0] core_snp_line;
  wire core_gnt_valid;
  wire [41:0] core_gnt_line;
  wire core_gnt_has_data;
  wire core_gnt_last;

  yl2_cport #(
      .SRC(SOURCE)
  ) u_cport (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (1'b1),
      .core_req_valid    (core_req_valid),
      .core_req_ready    (core_req_ready),
      .core_req_opcode   (core_req_opcode),
      .core_req_addr     (core_req_addr),
      .core_req_amo_op   (4'd0),
      .core_req_amo_size (1'b0),
      .core_req_two_beats(core_req_two_beats),
      .core_req_data     (256'd0),
      .core_req_mask     (32'd0),
      .core_req_poison   (1'b0),
      .core_req_last     (core_req_last),
      .core_evict_valid    (core_evict_valid),
      .core_evict_ready    (core_evict_ready),
      .core_evict_opcode   (core_evict_opcode),
      .core_evict_addr     (core_evict_addr),
      .core_evict_amo_op   (4'd0),
      .core_evict_amo_size (1'b0),
      .core_evict_two_beats(core_evict_two_beats),
      .core_evict_data     (256'd0),
      .core_evict_poison   (1'b0),
      .core_evict_last     (core_evict_last),
      .core_snp_valid    (core_snp_valid),
      .core_snp_ready    (core_snp_ready),
      .core_snp_opcode   (),
      .core_snp_line     (core_snp_line),
      .core_srsp_valid   (1'b0),
      .core_srsp_ready   (),
      .core_srsp_line    (42'd0),
      .core_srsp_state   (1'b0),
      .core_srsp_has_data(1'b0),
      .core_srsp_data    (256'd0),
      .core_srsp_poison  (1'b0),
      .core_srsp_last    (1'b0),
      .core_gnt_valid    (core_gnt_valid),
      .core_gnt_ready    (core_gnt_ready),
      .core_gnt_line     (core_gnt_line),
      .core_gnt_opcode   (),
      .core_gnt_state    (),
      .core_gnt_has_data (core_gnt_has_data),
      .core_gnt_error    (),
      .core_gnt_data     (),
      .core_gnt_poison   (),
      .core_gnt_last     (core_gnt_last),
      .core_ack_valid    (core_ack_valid),
      .core_ack_ready    (),
      .core_ack_line     (core_ack_line),
      .cp_req_valid      (cp_req_valid),
      .xb_req_ready      (src_req_ready[SOURCE]),
      .cp_req_bank       (cp_req_bank),
      .cp_req_hdr        (cp_req_hdr),
      .cp_req_data       (),
      .cp_req_mask       (),
      .cp_req_poison     (),
      .cp_req_last       (cp_req_last),
      .cp_evict_valid    (cp_evict_valid),
      .xb_evict_ready    (src_evict_ready[CORE]),
      .cp_evict_bank     (cp_evict_bank),
      .cp_evict_hdr      (cp_evict_hdr),
      .cp_evict_data     (),
      .cp_evict_poison   (),
      .cp_evict_last     (cp_evict_last),
      .cp_srsp_valid     (),
      .xb_srsp_ready     (1'b0),
      .cp_srsp_bank      (),
      .cp_srsp_hdr       (),
      .cp_srsp_data      (),
      .cp_srsp_poison    (),
      .cp_srsp_last      (),
      .xb_req_credit     (src_req_credit[SOURCE*4+:4]),
      .xb_evict_credit   (src_evict_credit[CORE*4+:4]),
      .xb_snp_valid      (dst_snp_valid[CORE*4+:4]),
      .xb_snp_hdr        (dst_snp_hdr),
      .xb_gntd_valid     (dst_gntd_valid[SOURCE*4+:4]),
      .xb_gntd_hdr       (dst_gntd_hdr),
      .xb_gntd_data      ({4 * 256{1'b0}}),
      .xb_gntd_poison    (4'd0),
      .xb_gntd_last      (dst_gntd_last),
      .xb_gntn_valid     (dst_gntn_valid[SOURCE*4+:4]),
      .xb_gntn_hdr       (dst_gntn_hdr),
      .cp_snp_credit     (cp_snp_credit),
      .cp_gntd_credit    (cp_gntd_credit),
      .cp_gntn_credit    (cp_gntn_credit),
      .cp_train_valid    (),
      .cp_train_addr     (),
      .pf_req_valid      (pf_req_valid),
      .pf_req_addr       (pf_req_addr),
      .cp_pf_ready       (cp_pf_ready)
  );
`endif

  // first beats of the source checked at the crossbar input
  reg lane_req_second_q;
  reg lane_evict_second_q;
  wire lane_req_transfer = cp_req_valid && src_req_ready[SOURCE];
  wire lane_evict_transfer = cp_evict_valid && src_evict_ready[CORE];
  wire lane_req_first = lane_req_transfer && !lane_req_second_q;
  wire lane_evict_first = lane_evict_transfer && !lane_evict_second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_req_second_q   <= 1'b0;
      lane_evict_second_q <= 1'b0;
    end else begin
      if (lane_req_transfer) lane_req_second_q <= !cp_req_last;
      if (lane_evict_transfer) lane_evict_second_q <= !cp_evict_last;
    end
  end

`ifdef RESPONSE_SIDE
  // merge state of the core port: one queue chosen, a second beat only from a data queue
  wire [7:0] gnt_force_select = u_cport.gnt_force_select_q;
  wire [3:0] snp_force_select = u_cport.snp_force_select_q;
  wire merge_ok = ((gnt_force_select & (gnt_force_select - 8'd1)) == 8'd0) &&
      ((snp_force_select & (snp_force_select - 4'd1)) == 4'd0) &&
      (!u_cport.gnt_force_q || u_cport.gnt_mid_q || (gnt_force_select & u_cport.head_valid) != 8'd0) &&
      (!u_cport.snp_force_q || (snp_force_select & u_cport.snp_head_valid) != 4'd0) &&
      (!u_cport.gnt_mid_q || (u_cport.gnt_force_q && gnt_force_select[7:4] == 4'd0));
  always @(posedge clk) begin
    if (rst_n && !first_cycle) merge_helper : assert (merge_ok);
  end
`endif

  // per bank: request side sinks, response side sources
  generate
    for (b = 0; b < YL2_BANKS; b = b + 1) begin : gen_bank
      localparam [1:0] BANK_ID = b;

      // request lane sink
      reg req_second_q;
      reg req_sent_q;
      reg req_return_q;
      reg [3:0] req_held_q;
      wire req_arrive = xb_req_valid[b] && !req_second_q && xb_req_hdr[b*62+58+:4] == SOURCE_ID;
      wire req_return = req_free[b] && req_held_q != 4'd0;

      // eviction lane sink
      reg evict_second_q;
      reg evict_sent_q;
      reg evict_return_q;
      reg [3:0] evict_held_q;
      wire evict_arrive = xb_evict_valid[b] && !evict_second_q && xb_evict_hdr[b*62+58+:4] == SOURCE_ID;
      wire evict_return = evict_free[b] && evict_held_q != 4'd0;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_second_q   <= 1'b0;
          req_sent_q     <= 1'b0;
          req_return_q   <= 1'b0;
          req_held_q     <= 4'd0;
          evict_second_q <= 1'b0;
          evict_sent_q   <= 1'b0;
          evict_return_q <= 1'b0;
          evict_held_q   <= 4'd0;
        end else begin
          if (xb_req_valid[b]) req_second_q <= !xb_req_last[b];
          req_sent_q   <= lane_req_first && cp_req_bank == BANK_ID;
          req_return_q <= req_return;
          req_held_q   <= req_held_q + {3'd0, req_arrive} - {3'd0, req_return};
          if (xb_evict_valid[b]) evict_second_q <= !xb_evict_last[b];
          evict_sent_q   <= lane_evict_first && cp_evict_bank == BANK_ID;
          evict_return_q <= evict_return;
          evict_held_q   <= evict_held_q + {3'd0, evict_arrive} - {3'd0, evict_return};
        end
      end

      assign bk_req_credit[b*9+:9] = {8'd0, req_return} << SOURCE;
      assign bk_evict_credit[b*8+:8] = CORE_BIT & {8{evict_return}};

      // snoops to the source checked, the line naming its bank
      wire snp_avail;
      wire [1:0] snp_count;
      reg snp_sent_q;
      reg snp_return_q;
      reg [3:0] snp_held_q;
      wire snp_arrive = dst_snp_valid[CORE*4+b];
      wire snp_leave = core_snp_valid && core_snp_ready && core_snp_line[1:0] == BANK_ID;

      assign bk_snp_valid[b] = snp_go[b] && snp_avail;
      assign bk_snp_targets[b*8+:8] = CORE_BIT;
      assign bk_snp_hdr[b*43+:43] = {snp_opcode[b], snp_line_high[b*40+:40], BANK_ID};

      yl2_credit #(
          .MAX(YL2_SNP_SLOTS)
      ) u_snp_credit (
          .clk  (clk),
          .rst_n(rst_n),
          .take (bk_snp_valid[b]),
          .give (xb_snp_credit[b*8+CORE]),
          .avail(snp_avail),
          .count(snp_count)
      );

      // grants with data, two beats with one header
      wire gntd_avail;
      wire [GNTD_COUNT_W-1:0] gntd_count;
      reg gntd_second_q;
      reg [52:0] gntd_hdr_q;
      reg gntd_sent_q;
      reg gntd_return_q;
      reg [3:0] gntd_held_q;
      wire [52:0] gntd_new_hdr = {
        gntd_dest[b*4+:4], 1'b0, gntd_state[b*2+:2], 4'd0, gntd_line_high[b*40+:40], BANK_ID
      };
      wire gntd_to_source = gntd_dest[b*4+:4] == SOURCE_ID;
      wire gntd_start = gntd_go[b] && !gntd_second_q && (!gntd_to_source || gntd_avail);
      wire gntd_end = gntd_go[b] && gntd_second_q;
      wire gntd_arrive = dst_gntd_valid[SOURCE*4+b] && !dst_gntd_last[b];
      wire gntd_leave = core_gnt_valid && core_gnt_ready && core_gnt_has_data && core_gnt_last &&
          core_gnt_line[1:0] == BANK_ID;

      always @(*) assume (gntd_dest[b*4+:4] < 4'd9 && gntn_dest[b*4+:4] < 4'd9);

`ifdef RESPONSE_SIDE
      // two lines per bank, enough for a snoop to meet a grant of its own line or another
      always @(*) begin
        assume (snp_line_high[b*40+:40] < 40'd2);
        assume (gntd_line_high[b*40+:40] < 40'd2);
        assume (gntn_line_high[b*40+:40] < 40'd2);
      end
`endif

      assign bk_gntd_valid[b] = gntd_start || gntd_end;
      assign bk_gntd_last[b] = gntd_second_q;
      assign bk_gntd_hdr[b*53+:53] = gntd_second_q ? gntd_hdr_q : gntd_new_hdr;

      yl2_credit #(
          .MAX(YL2_GNTD_SLOTS)
      ) u_gntd_credit (
          .clk  (clk),
          .rst_n(rst_n),
          .take (gntd_start && gntd_to_source),
          .give (xb_gntd_credit[b*9+SOURCE]),
          .avail(gntd_avail),
          .count(gntd_count)
      );

      // grants without data
      wire gntn_avail;
      wire [2:0] gntn_count;
      reg gntn_sent_q;
      reg gntn_return_q;
      reg [3:0] gntn_held_q;
      wire gntn_to_source = gntn_dest[b*4+:4] == SOURCE_ID;
      wire gntn_arrive = dst_gntn_valid[SOURCE*4+b];
      wire gntn_leave = core_gnt_valid && core_gnt_ready && !core_gnt_has_data &&
          core_gnt_line[1:0] == BANK_ID;

      assign bk_gntn_valid[b] = gntn_go[b] && (!gntn_to_source || gntn_avail);
      assign bk_gntn_hdr[b*53+:53] = {
        gntn_dest[b*4+:4], 1'b0, gntn_state[b*2+:2], 4'd0, gntn_line_high[b*40+:40], BANK_ID
      };

      yl2_credit #(
          .MAX(YL2_GNTN_SLOTS)
      ) u_gntn_credit (
          .clk  (clk),
          .rst_n(rst_n),
          .take (bk_gntn_valid[b] && gntn_to_source),
          .give (xb_gntn_credit[b*9+SOURCE]),
          .avail(gntn_avail),
          .count(gntn_count)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          snp_sent_q    <= 1'b0;
          snp_return_q  <= 1'b0;
          snp_held_q    <= 4'd0;
          gntd_second_q <= 1'b0;
          gntd_sent_q   <= 1'b0;
          gntd_return_q <= 1'b0;
          gntd_held_q   <= 4'd0;
          gntn_sent_q   <= 1'b0;
          gntn_return_q <= 1'b0;
          gntn_held_q   <= 4'd0;
        end else begin
          snp_sent_q   <= bk_snp_valid[b];
          snp_return_q <= cp_snp_credit[b];
          snp_held_q   <= snp_held_q + {3'd0, snp_arrive} - {3'd0, snp_leave};
          if (gntd_start) gntd_second_q <= 1'b1;
          else if (gntd_end) gntd_second_q <= 1'b0;
          gntd_sent_q   <= gntd_start && gntd_to_source;
          gntd_return_q <= cp_gntd_credit[b];
          gntd_held_q   <= gntd_held_q + {3'd0, gntd_arrive} - {3'd0, gntd_leave};
          gntn_sent_q   <= bk_gntn_valid[b] && gntn_to_source;
          gntn_return_q <= cp_gntn_credit[b];
          gntn_held_q   <= gntn_held_q + {3'd0, gntn_arrive} - {3'd0, gntn_leave};
        end
      end

      always @(posedge clk) begin
        if (gntd_start) gntd_hdr_q <= gntd_new_hdr;
      end

      // credits held, in flight and in use add up to the buffer depth
`ifdef IO_PORT
      wire [2:0] req_count = u_issue.gen_credit[b].u_req_credit.count_q;
      wire [1:0] evict_count = 2'd2;
`else
      wire [2:0] req_count = u_cport.gen_bank[b].u_req_credit.count_q;
      wire [1:0] evict_count = u_cport.gen_bank[b].u_evict_credit.count_q;
`endif
      wire [3:0] req_total = {1'b0, req_count} + {3'd0, req_sent_q} + req_held_q + {3'd0, req_return_q};
      wire [3:0] evict_total = {2'b0, evict_count} + {3'd0, evict_sent_q} + evict_held_q +
          {3'd0, evict_return_q};
      wire [3:0] snp_total = {2'b0, snp_count} + {3'd0, snp_sent_q} + snp_held_q + {3'd0, snp_return_q};
      wire [3:0] gntd_total = 4'(gntd_count) + {3'd0, gntd_sent_q} + gntd_held_q +
          {3'd0, gntd_return_q};
      wire [3:0] gntn_total = {1'b0, gntn_count} + {3'd0, gntn_sent_q} + gntn_held_q +
          {3'd0, gntn_return_q};

`ifdef RESPONSE_SIDE
      // induction helpers: crossbar stages, buffer pointers and contents agree with the counts
      wire [2:0] snp_buf_count = {1'b0, u_cport.gen_bank[b].u_snp_buf.count_q};
      wire snp_buf_rd = u_cport.gen_bank[b].u_snp_buf.read_ptr;
      wire snp_buf_wr = u_cport.gen_bank[b].u_snp_buf.write_ptr;
      wire [3:0] gntn_buf_count = {1'b0, u_cport.gen_bank[b].u_gntn_buf.count_q};
      wire [1:0] gntn_buf_rd = u_cport.gen_bank[b].u_gntn_buf.read_ptr;
      wire [1:0] gntn_buf_wr = u_cport.gen_bank[b].u_gntn_buf.write_ptr;
      wire [3:0] gntd_buf_count = 4'(u_cport.gen_bank[b].u_gntd_buf.count_q);
      wire [GNTD_PTR_W-1:0] gntd_buf_rd = u_cport.gen_bank[b].u_gntd_buf.read_ptr;
      wire [GNTD_PTR_W-1:0] gntd_buf_wr = u_cport.gen_bank[b].u_gntd_buf.write_ptr;
      wire gntd_mid = u_cport.gnt_mid_q && u_cport.gnt_force_select_q[b];
      wire xbar_gntd_last = u_xbar.gen_bank[b].gntd_valid_q[SOURCE] && u_xbar.gen_bank[b].gntd_q[0];
      wire bank_second_checked = gntd_second_q && gntd_hdr_q[52:49] == SOURCE_ID;
      wire gntd_second_on_way = (bank_second_checked && !gntd_sent_q) || xbar_gntd_last;
      reg [15:0] helper_fails;
      integer i;
      reg [GNTD_PTR_W-1:0] offset;

      always @(*) begin
        helper_fails = 16'd0;
        if (u_xbar.gen_bank[b].snp_valid_q[CORE] != snp_sent_q || u_xbar.gen_bank[b].snp_credit_q[CORE] != snp_return_q)
          helper_fails[0] = 1'b1;
        if (snp_sent_q && u_xbar.gen_bank[b].snp_hdr_q[1:0] != BANK_ID) helper_fails[1] = 1'b1;
        if (snp_buf_count != snp_held_q[2:0] || snp_held_q > 4'd2 ||
            u_cport.gen_bank[b].u_snp_buf.nonempty_q != (snp_buf_count != 3'd0) ||
            u_cport.gen_bank[b].u_snp_buf.full_q != (snp_buf_count == 3'd2) ||
            (snp_buf_rd != snp_buf_wr) != (snp_buf_count == 3'd1))
          helper_fails[2] = 1'b1;
        if (snp_buf_count != 3'd0 && u_cport.gen_bank[b].u_snp_buf.storage[snp_buf_rd][1:0] != BANK_ID)
          helper_fails[3] = 1'b1;
        if (snp_buf_count == 3'd2 && u_cport.gen_bank[b].u_snp_buf.storage[!snp_buf_rd][1:0] != BANK_ID)
          helper_fails[3] = 1'b1;
        if (u_xbar.gen_bank[b].gntn_valid_q[SOURCE] != gntn_sent_q || u_xbar.gen_bank[b].gntn_credit_q[SOURCE] != gntn_return_q)
          helper_fails[4] = 1'b1;
        if (u_xbar.gen_bank[b].gntn_valid_q != 9'd0 && u_xbar.gen_bank[b].gntn_hdr_q[1:0] != BANK_ID)
          helper_fails[5] = 1'b1;
        if (gntn_buf_count != gntn_held_q || gntn_held_q > 4'd4 ||
            u_cport.gen_bank[b].u_gntn_buf.nonempty_q != (gntn_buf_count != 4'd0) ||
            u_cport.gen_bank[b].u_gntn_buf.full_q != (gntn_buf_count == 4'd4) ||
            {2'd0, gntn_buf_wr - gntn_buf_rd} != gntn_buf_count[1:0])
          helper_fails[6] = 1'b1;
        for (i = 0; i < 4; i = i + 1) begin
          if (i < gntn_buf_count && u_cport.gen_bank[b].u_gntn_buf.storage[gntn_buf_rd+i[1:0]][1:0] != BANK_ID)
            helper_fails[7] = 1'b1;
        end
        if (gntd_sent_q != (u_xbar.gen_bank[b].gntd_valid_q[SOURCE] && !u_xbar.gen_bank[b].gntd_q[0]) ||
            u_xbar.gen_bank[b].gntd_credit_q[SOURCE] != gntd_return_q)
          helper_fails[8] = 1'b1;
        if (u_xbar.gen_bank[b].gntd_valid_q != 9'd0 && u_xbar.gen_bank[b].gntd_q[259:258] != BANK_ID)
          helper_fails[9] = 1'b1;
        if (gntd_sent_q && !bank_second_checked) helper_fails[10] = 1'b1;
        if (xbar_gntd_last && gntd_second_q) helper_fails[10] = 1'b1;
        if (gntd_buf_count + {3'd0, gntd_mid} + {3'd0, gntd_second_on_way} != {gntd_held_q[2:0], 1'b0} ||
            gntd_held_q > GNTD_LINES || gntd_buf_count > GNTD_BEATS ||
            u_cport.gen_bank[b].u_gntd_buf.nonempty_q != (gntd_buf_count != 4'd0) ||
            u_cport.gen_bank[b].u_gntd_buf.full_q != (gntd_buf_count == GNTD_BEATS) ||
            4'(GNTD_PTR_W'(gntd_buf_wr - gntd_buf_rd)) != (gntd_buf_count == GNTD_BEATS ? 4'd0 : gntd_buf_count))
          helper_fails[11] = 1'b1;
        for (i = 0; i < GNTD_BEATS; i = i + 1) begin
          offset = i[GNTD_PTR_W-1:0];
          if (i < gntd_buf_count && (u_cport.gen_bank[b].u_gntd_buf.storage[gntd_buf_rd+offset][259:258] != BANK_ID ||
              u_cport.gen_bank[b].u_gntd_buf.storage[gntd_buf_rd+offset][0] != (offset[0] ^ gntd_mid)))
            helper_fails[12] = 1'b1;
        end
        if (snp_count > 2'd2 || 4'(gntd_count) > GNTD_LINES || gntn_count > 3'd4) helper_fails[13] = 1'b1;
      end
`endif

      always @(posedge clk) begin
        if (rst_n && !first_cycle) begin
`ifdef REQUEST_SIDE
          req_credits_kept : assert (req_total == 4'd4 && req_held_q <= 4'd4);
`ifndef IO_PORT
          evict_credits_kept : assert (evict_total == 4'd2 && evict_held_q <= 4'd2);
`endif
`endif
`ifdef RESPONSE_SIDE
          snp_credits_kept : assert (snp_total == 4'd2 && snp_held_q <= 4'd2);
          gntd_credits_kept : assert (gntd_total == GNTD_LINES && gntd_held_q <= GNTD_LINES);
          gntn_credits_kept : assert (gntn_total == 4'd4 && gntn_held_q <= 4'd4);
          response_helpers : assert (helper_fails == 16'd0);
`endif
        end
      end
    end
  endgenerate

endmodule
