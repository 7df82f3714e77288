module yl2_mem (
    clk,
    rst_n,
    dir_init_done,
    mm_wb_avail,
    mm_wb_free_idx,
    mm_wb_freed,
    mm_wb_freed_idx,
    tp_wb_alloc_t3,
    tp_wb_line_t3,
    tp_wb_array_t3,
    tp_wb_wait_t3,
    tp_wb_poison_t3,
    ms_rd_valid,
    mm_rd_ready,
    ms_rd_id,
    ms_rd_line,
    mm_fill_valid,
    mm_fill_id,
    mm_fill_beat,
    mm_fill_data,
    mm_fill_poison,
    dt_fill_free,
    ms_wb_release_valid,
    ms_wb_release_idx,
    dt_wb_valid,
    dt_wb_idx,
    dt_wb_beat,
    dt_wb_data,
    dt_wb_poison,
    sn_wb_valid,
    sn_wb_idx,
    sn_wb_beat,
    sn_wb_data,
    sn_wb_poison,
    mm_err_valid,
    mm_err_kind,
    mm_err_addr,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wuser,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_ruser,
    m_axi_rvalid,
    m_axi_rready
);

  // the shared constants are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Queue counts and the one-hot write grant are left open, and so are the
  // readies of the W queue, whose space is reserved before the buffer read,
  // and of the W order queue, which has a place for every write slot.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam ENTRIES = YL2_WB_ENTRIES;
  localparam SLOTS = YL2_WR_SLOTS;
  localparam SLOT_W = YL2_WR_SLOT_W;
  localparam BEAT_W = YL2_DATA_W + 1;
  localparam W_DEPTH = 4;
  localparam W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam [W_COUNT_W:0] W_PLACES = W_DEPTH;
  localparam READ_IDS = 1 << YL2_MEM_ID_W;
  localparam CREDIT_W = $clog2(YL2_FILL_LINES + 1);
  localparam [CREDIT_W-1:0] CREDITS = YL2_FILL_LINES;
  localparam [3:0] ERR_KIND_WRITE = 4'd4;
  localparam [3:0] ERR_KIND_READ = 4'd5;

  input clk;
  input rst_n;
  input dir_init_done;

  output mm_wb_avail;
  output reg [YL2_WB_W-1:0] mm_wb_free_idx;
  output mm_wb_freed;
  output reg [YL2_WB_W-1:0] mm_wb_freed_idx;
  input tp_wb_alloc_t3;
  input [YL2_LINE_W-1:0] tp_wb_line_t3;
  input tp_wb_array_t3;
  input tp_wb_wait_t3;
  input tp_wb_poison_t3;

  input ms_rd_valid;
  output mm_rd_ready;
  input [YL2_MEM_ID_W-1:0] ms_rd_id;
  input [YL2_LINE_W-1:0] ms_rd_line;
  output mm_fill_valid;
  output [YL2_MEM_ID_W-1:0] mm_fill_id;
  output mm_fill_beat;
  output [YL2_DATA_W-1:0] mm_fill_data;
  output mm_fill_poison;
  input [1:0] dt_fill_free;
  input ms_wb_release_valid;
  input [YL2_WB_W-1:0] ms_wb_release_idx;

  input dt_wb_valid;
  input [YL2_WB_W-1:0] dt_wb_idx;
  input dt_wb_beat;
  input [YL2_DATA_W-1:0] dt_wb_data;
  input dt_wb_poison;
  input sn_wb_valid;
  input [YL2_WB_W-1:0] sn_wb_idx;
  input sn_wb_beat;
  input [YL2_DATA_W-1:0] sn_wb_data;
  input sn_wb_poison;

  output mm_err_valid;
  output [3:0] mm_err_kind;
  output [YL2_ADDR_W-1:0] mm_err_addr;

  output [YL2_MEM_ID_W-1:0] m_axi_awid;
  output [YL2_ADDR_W-1:0] m_axi_awaddr;
  output [7:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output [3:0] m_axi_awcache;
  output [2:0] m_axi_awprot;
  output m_axi_awvalid;
  input m_axi_awready;
  output [YL2_DATA_W-1:0] m_axi_wdata;
  output [YL2_STRB_W-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wuser;
  output m_axi_wvalid;
  input m_axi_wready;
  // write IDs are slot numbers below 16, and only bit 1 of a response tells an error
  /* verilator lint_off UNUSEDSIGNAL */
  input [YL2_MEM_ID_W-1:0] m_axi_bid;
  input [1:0] m_axi_bresp;
  input [1:0] m_axi_rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input m_axi_bvalid;
  output m_axi_bready;
  output [YL2_MEM_ID_W-1:0] m_axi_arid;
  output [YL2_ADDR_W-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  output m_axi_arvalid;
  input m_axi_arready;
  input [YL2_MEM_ID_W-1:0] m_axi_rid;
  input [YL2_DATA_W-1:0] m_axi_rdata;
  input m_axi_rlast;
  input m_axi_ruser;
  input m_axi_rvalid;
  output m_axi_rready;

  // writeback entries
  reg [ENTRIES-1:0] wb_valid;
  reg [ENTRIES-1:0] wb_array;
  reg [ENTRIES-1:0] wb_wait;
  reg [ENTRIES-1:0] wb_released;
  reg [ENTRIES-1:0] wb_array_beat0;
  reg [ENTRIES-1:0] wb_array_beat1;
  reg [ENTRIES-1:0] wb_snoop_beat0;
  reg [ENTRIES-1:0] wb_snoop_beat1;
  reg [ENTRIES-1:0] wb_issued;
  reg [ENTRIES-1:0] wb_done;
  reg [ENTRIES-1:0] wb_poison;
  reg [YL2_LINE_W-1:0] wb_line[0:ENTRIES-1];
  // older entries of the same line that have not been freed yet
  reg [ENTRIES-1:0] wb_after[0:ENTRIES-1];

  // AXI write slots, each naming the entry whose write it carries
  reg [SLOTS-1:0] slot_valid;
  reg [YL2_WB_W-1:0] slot_entry[0:SLOTS-1];

  reg running_q;
  reg w_beat_q;
  reg fwd_active;
  reg [YL2_WB_W-1:0] fwd_idx;
  reg [YL2_MEM_ID_W-1:0] fwd_id;
  reg fwd_beat;

  wire [ENTRIES-1:0] has_data = wb_array | wb_snoop_beat0 | wb_snoop_beat1;
  wire [ENTRIES-1:0] data_complete = (~wb_array | (wb_array_beat0 & wb_array_beat1)) &
      ~(wb_snoop_beat0 ^ wb_snoop_beat1);
  wire [ENTRIES-1:0] cleared = ~wb_wait | wb_released;

  wire rq_valid;
  wire rq_ready;
  wire [YL2_MEM_ID_W-1:0] rq_id;
  wire [YL2_LINE_W-1:0] rq_line;

  wire [ENTRIES-1:0] write_ready;
  wire [ENTRIES-1:0] drop;
  wire [ENTRIES-1:0] free_on_b;
  // the entry whose B arrives this cycle is freed at once
  wire [ENTRIES-1:0] b_now;
  wire b_take = m_axi_bvalid && m_axi_bready;
  wire [SLOT_W-1:0] b_slot = m_axi_bid[SLOT_W-1:0];
  wire [YL2_WB_W-1:0] b_entry = slot_entry[b_slot];
  wire [ENTRIES-1:0] superseded;
  wire [ENTRIES-1:0] alloc_match;
  wire [ENTRIES-1:0] read_match;
  wire [ENTRIES-1:0] freeable;
  reg [ENTRIES-1:0] free;

  genvar entry;
  genvar newer;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire [ENTRIES-1:0] newer_with_data;
      for (newer = 0; newer < ENTRIES; newer = newer + 1) begin : g_newer
        assign newer_with_data[newer] = wb_valid[newer] && has_data[newer] && wb_after[newer][entry];
      end
      assign superseded[entry] = |newer_with_data;
      assign write_ready[entry] = wb_valid[entry] && !wb_issued[entry] && data_complete[entry] &&
          (has_data[entry] || wb_poison[entry]) && cleared[entry] && !(|wb_after[entry]);
      assign drop[entry] = wb_valid[entry] && wb_wait[entry] && wb_released[entry] &&
          !has_data[entry] && !wb_poison[entry] && !wb_issued[entry];
      assign b_now[entry] = b_take && b_entry == entry;
      assign free_on_b[entry] = wb_valid[entry] && (wb_done[entry] || b_now[entry]) &&
          !(fwd_active && fwd_idx == entry);
      assign alloc_match[entry] = wb_valid[entry] && (wb_line[entry] == tp_wb_line_t3);
      assign read_match[entry] = wb_valid[entry] && (wb_line[entry] == rq_line);
    end
  endgenerate

  assign freeable = drop | free_on_b;

  // One entry is freed per cycle, the lowest, so that the freed index is exact.
  // The others stay freeable and follow in later cycles.
  always @(*) begin : lowest_freeable
    integer i;

    free = {ENTRIES{1'b0}};
    mm_wb_freed_idx = {YL2_WB_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (freeable[i]) begin
        free = {ENTRIES{1'b0}};
        free[i] = 1'b1;
        mm_wb_freed_idx = i[YL2_WB_W-1:0];
      end
    end
  end

  // lowest free entry
  always @(*) begin : lowest_free
    integer i;

    mm_wb_free_idx = {YL2_WB_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!wb_valid[i]) mm_wb_free_idx = i[YL2_WB_W-1:0];
    end
  end

  assign mm_wb_avail = ~&wb_valid;
  assign mm_wb_freed = |free;

  // lowest free write slot
  reg [SLOT_W-1:0] free_slot;
  always @(*) begin : lowest_free_slot
    integer i;

    free_slot = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (!slot_valid[i]) free_slot = i[SLOT_W-1:0];
    end
  end

  wire slot_avail = ~&slot_valid;

  // write issue order
  // An AW goes out for a ready entry whenever a slot is free. Its W beats are
  // read later, in AW order, from the W order queue.
  wire write_grant_valid;
  wire [YL2_WB_W-1:0] write_grant_idx;
  wire aw_in_ready;
  wire wr_start = write_grant_valid && aw_in_ready && slot_avail;

  yl2_rr_arb #(
      .N(ENTRIES)
  ) u_write_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (write_ready),
      .advance    (wr_start),
      .grant      (),
      .grant_valid(write_grant_valid),
      .grant_idx  (write_grant_idx)
  );

  // reads: forward from the youngest entry holding the line, else memory
  wire [ENTRIES-1:0] source = read_match & has_data & ~superseded & ~wb_done & ~b_now;
  wire forward = |source;
  wire source_complete = |(source & data_complete);
  reg [YL2_WB_W-1:0] source_idx;
  always @(*) begin : source_select
    integer i;

    source_idx = {YL2_WB_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (source[i]) source_idx = source_idx | i[YL2_WB_W-1:0];
    end
  end

  wire ar_in_ready;
  wire fwd_credit;
  wire fwd_start = rq_valid && forward && source_complete && !fwd_active && fwd_credit;
  wire ar_push = rq_valid && !forward && ar_in_ready;
  assign rq_ready = fwd_start || ar_push;

  // a read passes the empty queue in the cycle it arrives
  wire rq_queued;
  wire [YL2_MEM_ID_W-1:0] rq_queued_id;
  wire [YL2_LINE_W-1:0] rq_queued_line;
  wire rq_bypass = !rq_queued && rq_ready;

  assign rq_valid = rq_queued || ms_rd_valid;
  assign rq_id = rq_queued ? rq_queued_id : ms_rd_id;
  assign rq_line = rq_queued ? rq_queued_line : ms_rd_line;

  yl2_fifo #(
      .WIDTH(YL2_MEM_ID_W + YL2_LINE_W),
      .DEPTH(2)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ms_rd_valid && !rq_bypass),
      .in_ready (mm_rd_ready),
      .in_data  ({ms_rd_id, ms_rd_line}),
      .out_valid(rq_queued),
      .out_ready(rq_queued && rq_ready),
      .out_data ({rq_queued_id, rq_queued_line}),
      .count    ()
  );

  // W order
  wire w_order_valid;
  wire [YL2_WB_W-1:0] w_order_idx;

  // buffer read port, forwarding first but never into a cycle with an R beat
  wire [W_COUNT_W-1:0] w_count;
  reg w_inflight_q;
  reg w_last_q;
  reg fwd_out_q;
  reg [YL2_MEM_ID_W-1:0] fwd_out_id_q;
  reg fwd_out_beat_q;
  reg use_snoop_q;
  reg read_poison_q;
  reg read_empty_q;

  wire slot_taken;
  wire fwd_read = fwd_active && !slot_taken;
  wire w_space = ({1'b0, w_count} + {{W_COUNT_W{1'b0}}, w_inflight_q}) < W_PLACES;
  // with no write queued, the first beat is read in the cycle of the AW
  wire w_read = !fwd_read && (w_order_valid || wr_start) && w_space;
  wire [YL2_WB_W-1:0] w_idx_now = w_order_valid ? w_order_idx : write_grant_idx;
  wire w_beat_now = w_beat_q;
  wire w_order_pop = w_read && w_beat_q;
  wire buffer_ren = fwd_read || w_read;
  wire [YL2_WB_W-1:0] read_idx = fwd_read ? fwd_idx : w_idx_now;
  wire read_beat = fwd_read ? fwd_beat : w_beat_now;
  wire read_snoop = read_beat ? wb_snoop_beat1[read_idx] : wb_snoop_beat0[read_idx];

  wire [BEAT_W-1:0] array_copy;
  wire [BEAT_W-1:0] snoop_copy;

  yl2_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(2 * ENTRIES)
  ) u_array_copy_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (buffer_ren),
      .raddr({read_idx, read_beat}),
      .rdata(array_copy),
      .wen  (dt_wb_valid),
      .waddr({dt_wb_idx, dt_wb_beat}),
      .wdata({dt_wb_poison, dt_wb_data}),
      .wmask({BEAT_W{1'b1}})
  );

  yl2_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(2 * ENTRIES)
  ) u_snoop_copy_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (buffer_ren),
      .raddr({read_idx, read_beat}),
      .rdata(snoop_copy),
      .wen  (sn_wb_valid),
      .waddr({sn_wb_idx, sn_wb_beat}),
      .wdata({sn_wb_poison, sn_wb_data}),
      .wmask({BEAT_W{1'b1}})
  );

  // a poisoned entry that received no copy is written as zeros
  wire [BEAT_W-1:0] copy_beat = use_snoop_q ? snoop_copy : array_copy;
  wire [BEAT_W-1:0] buffer_beat = read_empty_q ? {1'b1, {YL2_DATA_W{1'b0}}} :
      {copy_beat[YL2_DATA_W] || read_poison_q, copy_beat[YL2_DATA_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_inflight_q <= 1'b0;
      fwd_out_q    <= 1'b0;
    end else begin
      w_inflight_q <= w_read;
      fwd_out_q    <= fwd_read;
    end
  end

  always @(posedge clk) begin
    if (buffer_ren) begin
      use_snoop_q    <= read_snoop;
      read_poison_q  <= wb_poison[read_idx];
      read_empty_q   <= !has_data[read_idx];
      w_last_q       <= read_beat;
      fwd_out_id_q   <= fwd_id;
      fwd_out_beat_q <= read_beat;
    end
  end

  // write address and data
  wire [    SLOT_W-1:0] aw_slot;
  wire [YL2_LINE_W-1:0] aw_line;

  yl2_fifo #(
      .WIDTH(SLOT_W + YL2_LINE_W),
      .DEPTH(2)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_start),
      .in_ready (aw_in_ready),
      .in_data  ({free_slot, wb_line[write_grant_idx]}),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data ({aw_slot, aw_line}),
      .count    ()
  );

  yl2_fifo #(
      .WIDTH(YL2_WB_W),
      .DEPTH(SLOTS)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_start),
      .in_ready (),
      .in_data  (write_grant_idx),
      .out_valid(w_order_valid),
      .out_ready(w_order_pop),
      .out_data (w_order_idx),
      .count    ()
  );

  yl2_fifo #(
      .WIDTH(BEAT_W + 1),
      .DEPTH(W_DEPTH)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_inflight_q),
      .in_ready (),
      .in_data  ({w_last_q, buffer_beat}),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data ({m_axi_wlast, m_axi_wuser, m_axi_wdata}),
      .count    (w_count)
  );

  assign m_axi_awid    = {{YL2_MEM_ID_W - SLOT_W{1'b0}}, aw_slot};
  assign m_axi_awaddr  = {aw_line, {YL2_OFFSET_W{1'b0}}};
  assign m_axi_awlen   = 8'd1;
  assign m_axi_awsize  = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_wstrb   = {YL2_STRB_W{1'b1}};

  // read address
  wire [YL2_LINE_W-1:0] ar_line;

  yl2_fifo #(
      .WIDTH(YL2_MEM_ID_W + YL2_LINE_W),
      .DEPTH(2)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_push),
      .in_ready (ar_in_ready),
      .in_data  ({rq_id, rq_line}),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data ({m_axi_arid, ar_line}),
      .count    ()
  );

  assign m_axi_araddr  = {ar_line, {YL2_OFFSET_W{1'b0}}};
  assign m_axi_arlen   = 8'd1;
  assign m_axi_arsize  = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

  // read data
  // A fill takes one of the line buffers in yl2_data from its first beat to
  // its last, and those buffers are credited here. Every R beat is also
  // written to a store with one place per read ID, so a beat that finds no
  // credit or no free output waits there while rready stays high.
  reg r_valid_q;
  reg r_direct_q;
  reg [YL2_MEM_ID_W-1:0] r_id_q;
  reg r_beat_q;
  reg [YL2_DATA_W-1:0] r_data_q;
  reg r_poison_q;
  reg r_error_q;
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire r_error = m_axi_rresp[1];

  reg [CREDIT_W-1:0] credits_q;
  reg [READ_IDS-1:0] released;
  reg [READ_IDS-1:0] held0;
  reg [READ_IDS-1:0] held1;
  wire [READ_IDS-1:0] waiting = held0 & ~released;
  wire credit_free = credits_q != {CREDIT_W{1'b0}};

  // output slot of the next cycle: direct beat, then store beat, then forward
  wire direct_next = r_take && released[m_axi_rid] && m_axi_rlast;
  wire direct_first = r_take && !m_axi_rlast && credit_free && !(|waiting);
  wire direct = direct_next || direct_first;

  reg [YL2_MEM_ID_W-1:0] next_id;
  always @(*) begin : next_held
    integer i;

    next_id = {YL2_MEM_ID_W{1'b0}};
    for (i = READ_IDS - 1; i >= 0; i = i - 1) begin
      if (held1[i] && released[i]) next_id = i[YL2_MEM_ID_W-1:0];
    end
  end
  wire store_next = !direct && |(held1 & released);

  wire start_valid;
  wire [YL2_MEM_ID_W-1:0] start_id;
  wire store_first = !direct && !store_next && !fwd_active && start_valid && credit_free;

  yl2_rr_arb #(
      .N(READ_IDS)
  ) u_store_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (waiting),
      .advance    (store_first),
      .grant      (),
      .grant_valid(start_valid),
      .grant_idx  (start_id)
  );

  wire store_read = store_next || store_first;
  wire [YL2_MEM_ID_W-1:0] store_id = store_next ? next_id : start_id;
  wire store_beat = store_next;
  assign slot_taken = direct || store_next;
  assign fwd_credit = credit_free && !direct_first && !store_first && !(|waiting);

  wire credit_take = direct_first || store_first || fwd_start;
  wire [CREDIT_W-1:0] credits_next = credits_q - {{CREDIT_W - 1{1'b0}}, credit_take} +
      {{CREDIT_W - 2{1'b0}}, dt_fill_free};

  wire [BEAT_W-1:0] store_rdata;
  reg store_out_q;
  reg [YL2_MEM_ID_W-1:0] store_out_id_q;
  reg store_out_beat_q;

  yl2_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(2 * READ_IDS)
  ) u_fill_store (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (store_read),
      .raddr({store_id, store_beat}),
      .rdata(store_rdata),
      .wen  (r_valid_q && !r_direct_q),
      .waddr({r_id_q, r_beat_q}),
      .wdata({r_poison_q, r_data_q}),
      .wmask({BEAT_W{1'b1}})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_direct_q <= 1'b0;
      r_error_q <= 1'b0;
      store_out_q <= 1'b0;
      store_out_id_q <= {YL2_MEM_ID_W{1'b0}};
      store_out_beat_q <= 1'b0;
      credits_q <= CREDITS;
      released <= {READ_IDS{1'b0}};
      held0 <= {READ_IDS{1'b0}};
      held1 <= {READ_IDS{1'b0}};
    end else begin
      r_valid_q   <= r_take;
      r_direct_q  <= direct;
      r_error_q   <= r_take && r_error;
      store_out_q <= store_read;
      if (store_read) begin
        store_out_id_q   <= store_id;
        store_out_beat_q <= store_beat;
      end
      credits_q <= credits_next;

      // held beats
      if (r_valid_q && !r_direct_q) begin
        if (r_beat_q) held1[r_id_q] <= 1'b1;
        else held0[r_id_q] <= 1'b1;
      end
      if (store_read) begin
        if (store_beat) held1[store_id] <= 1'b0;
        else held0[store_id] <= 1'b0;
      end

      // a line keeps its credit until its last beat is out
      if (direct_first) released[m_axi_rid] <= 1'b1;
      if (store_first) released[start_id] <= 1'b1;
      if (r_valid_q && r_direct_q && r_beat_q) released[r_id_q] <= 1'b0;
      if (store_out_q && store_out_beat_q) released[store_out_id_q] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      r_id_q     <= m_axi_rid;
      r_beat_q   <= m_axi_rlast;
      r_data_q   <= m_axi_rdata;
      r_poison_q <= r_error || m_axi_ruser;
    end
  end

  wire fill_direct = r_valid_q && r_direct_q;

  assign m_axi_rready = running_q;
  assign mm_fill_valid = fill_direct || store_out_q || fwd_out_q;
  assign mm_fill_id = fill_direct ? r_id_q : store_out_q ? store_out_id_q : fwd_out_id_q;
  assign mm_fill_beat = fill_direct ? r_beat_q : store_out_q ? store_out_beat_q : fwd_out_beat_q;
  assign mm_fill_data = fill_direct ? r_data_q : store_out_q ? store_rdata[YL2_DATA_W-1:0] :
      buffer_beat[YL2_DATA_W-1:0];
  assign mm_fill_poison = fill_direct ? r_poison_q : store_out_q ? store_rdata[YL2_DATA_W] :
      buffer_beat[YL2_DATA_W];

  // line of every read in flight, for the error log
  wire [YL2_LINE_W-1:0] r_error_line;

  yl2_ram_1r1w #(
      .WIDTH(YL2_LINE_W),
      .DEPTH(READ_IDS)
  ) u_read_lines (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (r_take),
      .raddr(m_axi_rid),
      .rdata(r_error_line),
      .wen  (ar_push),
      .waddr(rq_id),
      .wdata(rq_line),
      .wmask({YL2_LINE_W{1'b1}})
  );

  // write responses
  reg b_error_q;
  reg [YL2_LINE_W-1:0] b_error_line_q;

  // A write error waits while a read error takes the single event output, and
  // B is held meanwhile so that no second write error is lost.
  assign m_axi_bready = running_q && !b_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_error_q <= 1'b0;
    end else if (b_take && m_axi_bresp[1]) begin
      b_error_q <= 1'b1;
    end else if (!r_error_q) begin
      b_error_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (b_take && m_axi_bresp[1]) b_error_line_q <= wb_line[b_entry];
  end

  assign mm_err_valid = r_error_q || b_error_q;
  assign mm_err_kind  = r_error_q ? ERR_KIND_READ : ERR_KIND_WRITE;
  assign mm_err_addr  = {r_error_q ? r_error_line : b_error_line_q, {YL2_OFFSET_W{1'b0}}};

  // issue and forward engines
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q  <= 1'b0;
      w_beat_q   <= 1'b0;
      fwd_active <= 1'b0;
      fwd_idx    <= {YL2_WB_W{1'b0}};
      fwd_id     <= {YL2_MEM_ID_W{1'b0}};
      fwd_beat   <= 1'b0;
    end else begin
      running_q <= dir_init_done;

      if (w_read) w_beat_q <= !w_beat_q;

      if (fwd_start) begin
        fwd_active <= 1'b1;
        fwd_idx    <= source_idx;
        fwd_id     <= rq_id;
        fwd_beat   <= 1'b0;
      end else if (fwd_read) begin
        fwd_beat <= 1'b1;
        if (fwd_beat) fwd_active <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (tp_wb_alloc_t3) wb_line[mm_wb_free_idx] <= tp_wb_line_t3;
  end

  // entry state
  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid       <= {ENTRIES{1'b0}};
      wb_array       <= {ENTRIES{1'b0}};
      wb_wait        <= {ENTRIES{1'b0}};
      wb_released    <= {ENTRIES{1'b0}};
      wb_array_beat0 <= {ENTRIES{1'b0}};
      wb_array_beat1 <= {ENTRIES{1'b0}};
      wb_snoop_beat0 <= {ENTRIES{1'b0}};
      wb_snoop_beat1 <= {ENTRIES{1'b0}};
      wb_issued      <= {ENTRIES{1'b0}};
      wb_done        <= {ENTRIES{1'b0}};
      wb_poison      <= {ENTRIES{1'b0}};
      for (k = 0; k < ENTRIES; k = k + 1) begin
        wb_after[k] <= {ENTRIES{1'b0}};
      end
    end else begin
      wb_valid <= wb_valid & ~free;
      for (k = 0; k < ENTRIES; k = k + 1) begin
        wb_after[k] <= wb_after[k] & ~free;
      end

      if (tp_wb_alloc_t3) begin
        wb_valid[mm_wb_free_idx]       <= 1'b1;
        wb_array[mm_wb_free_idx]       <= tp_wb_array_t3;
        wb_wait[mm_wb_free_idx]        <= tp_wb_wait_t3;
        wb_released[mm_wb_free_idx]    <= 1'b0;
        wb_array_beat0[mm_wb_free_idx] <= 1'b0;
        wb_array_beat1[mm_wb_free_idx] <= 1'b0;
        wb_snoop_beat0[mm_wb_free_idx] <= 1'b0;
        wb_snoop_beat1[mm_wb_free_idx] <= 1'b0;
        wb_issued[mm_wb_free_idx]      <= 1'b0;
        wb_done[mm_wb_free_idx]        <= 1'b0;
        wb_poison[mm_wb_free_idx]      <= tp_wb_poison_t3;
        wb_after[mm_wb_free_idx]       <= alloc_match & ~free;
      end

      if (ms_wb_release_valid) wb_released[ms_wb_release_idx] <= 1'b1;

      if (dt_wb_valid) begin
        if (dt_wb_beat) wb_array_beat1[dt_wb_idx] <= 1'b1;
        else wb_array_beat0[dt_wb_idx] <= 1'b1;
      end

      if (sn_wb_valid) begin
        if (sn_wb_beat) wb_snoop_beat1[sn_wb_idx] <= 1'b1;
        else wb_snoop_beat0[sn_wb_idx] <= 1'b1;
      end

      if (wr_start) wb_issued[write_grant_idx] <= 1'b1;
      if (b_take) wb_done[b_entry] <= 1'b1;
    end
  end

  // a slot is free again at its B, while its entry may stay for a forward in progress
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= {SLOTS{1'b0}};
    end else begin
      if (b_take) slot_valid[b_slot] <= 1'b0;
      if (wr_start) slot_valid[free_slot] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (wr_start) slot_entry[free_slot] <= write_grant_idx;
  end

endmodule
