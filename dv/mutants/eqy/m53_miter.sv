module yl2_iop_rd_m53_miter (
    input clk,
    input rst_n,
    input init_done,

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
    input [255:0] fill_data,
    input fill_poison,
    input fill_error,
    input fail_valid,
    input [3:0] fail_slot
);

  localparam TXNS = 8;
  localparam SLOTS = 16;
  localparam ROB_ROWS = 32;
  localparam RQ_DEPTH = 2;
  localparam OUT_DEPTH = 3;

  // reset in the first step, free after it
  reg first_cycle = 1'b1;
  always @(posedge clk) first_cycle <= 1'b0;

  // outputs of the unmodified design
  wire gold_arready;
  wire [3:0] gold_rid;
  wire [255:0] gold_rdata;
  wire [1:0] gold_rresp;
  wire gold_rlast;
  wire gold_rvalid;
  wire gold_rq_valid;
  wire [41:0] gold_rq_line;
  wire [3:0] gold_rq_slot;

  // outputs of the mutant
  wire gate_arready;
  wire [3:0] gate_rid;
  wire [255:0] gate_rdata;
  wire [1:0] gate_rresp;
  wire gate_rlast;
  wire gate_rvalid;
  wire gate_rq_valid;
  wire [41:0] gate_rq_line;
  wire [3:0] gate_rq_slot;

  yl2_iop_rd gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(gold_arready),
      .s_axi_rid    (gold_rid),
      .s_axi_rdata  (gold_rdata),
      .s_axi_rresp  (gold_rresp),
      .s_axi_rlast  (gold_rlast),
      .s_axi_rvalid (gold_rvalid),
      .s_axi_rready (s_axi_rready),
      .rq_valid     (gold_rq_valid),
      .rq_ready     (rq_ready),
      .rq_line      (gold_rq_line),
      .rq_slot      (gold_rq_slot),
      .fill_valid   (fill_valid),
      .fill_slot    (fill_slot),
      .fill_beat    (fill_beat),
      .fill_data    (fill_data),
      .fill_poison  (fill_poison),
      .fill_error   (fill_error),
      .fail_valid   (fail_valid),
      .fail_slot    (fail_slot)
  );

  yl2_iop_rd_gate gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(gate_arready),
      .s_axi_rid    (gate_rid),
      .s_axi_rdata  (gate_rdata),
      .s_axi_rresp  (gate_rresp),
      .s_axi_rlast  (gate_rlast),
      .s_axi_rvalid (gate_rvalid),
      .s_axi_rready (s_axi_rready),
      .rq_valid     (gate_rq_valid),
      .rq_ready     (rq_ready),
      .rq_line      (gate_rq_line),
      .rq_slot      (gate_rq_slot),
      .fill_valid   (fill_valid),
      .fill_slot    (fill_slot),
      .fill_beat    (fill_beat),
      .fill_data    (fill_data),
      .fill_poison  (fill_poison),
      .fill_error   (fill_error),
      .fail_valid   (fail_valid),
      .fail_slot    (fail_slot)
  );

  // Storage without reset starts with equal contents in both copies. Every
  // other register is reset in the first step.
  genvar i;
  generate
    for (i = 0; i < TXNS; i = i + 1) begin : gen_txn_init
      always @(*) begin
        if (first_cycle) begin
          assume (gold.first_slot_q[i] == gate.first_slot_q[i]);
          assume (gold.u_table.id_q[i] == gate.u_table.id_q[i]);
          assume (gold.u_table.addr_q[i] == gate.u_table.addr_q[i]);
          assume (gold.u_table.len_q[i] == gate.u_table.len_q[i]);
          assume (gold.u_table.size_q[i] == gate.u_table.size_q[i]);
          assume (gold.u_table.burst_q[i] == gate.u_table.burst_q[i]);
        end
      end
    end
    for (i = 0; i < SLOTS; i = i + 1) begin : gen_slot_init
      always @(*) begin
        if (first_cycle) assume (gold.slot_next_q[i] == gate.slot_next_q[i]);
      end
    end
    for (i = 0; i < ROB_ROWS; i = i + 1) begin : gen_rob_init
      always @(*) begin
        if (first_cycle) assume (gold.u_rob.mem[i] == gate.u_rob.mem[i]);
      end
    end
    for (i = 0; i < RQ_DEPTH; i = i + 1) begin : gen_rq_init
      always @(*) begin
        if (first_cycle) assume (gold.u_rq_fifo.storage[i] == gate.u_rq_fifo.storage[i]);
      end
    end
    for (i = 0; i < OUT_DEPTH; i = i + 1) begin : gen_out_init
      always @(*) begin
        if (first_cycle) assume (gold.u_r_out.storage[i] == gate.u_r_out.storage[i]);
      end
    end
  endgenerate

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
      assume (gold.u_rob.bypass_data_q == gate.u_rob.bypass_data_q);
      assume (gold.u_rob.g_array.rdata_q == gate.u_rob.g_array.rdata_q);
    end
  end

  // every output in every step
  always @(*) begin
    assert (gold_arready == gate_arready);
    assert (gold_rvalid == gate_rvalid);
    assert (gold_rid == gate_rid);
    assert (gold_rdata == gate_rdata);
    assert (gold_rresp == gate_rresp);
    assert (gold_rlast == gate_rlast);
    assert (gold_rq_valid == gate_rq_valid);
    assert (gold_rq_line == gate_rq_line);
    assert (gold_rq_slot == gate_rq_slot);
  end

  // Induction strengthening. Every register is equal in both copies, except
  // the transaction index of the splitter while the splitter is idle.
  always @(*) begin
    assert (gold.split_valid_q == gate.split_valid_q);
    assert (!gold.split_valid_q || (gold.split_index_q == gate.split_index_q));
    assert (gold.txn_unsplit_q == gate.txn_unsplit_q);
    assert (gold.split_mid_q == gate.split_mid_q);
    assert (gold.split_addr_q == gate.split_addr_q);
    assert (gold.split_left_q == gate.split_left_q);
    assert (gold.split_start_q == gate.split_start_q);
    assert (gold.split_slot_q == gate.split_slot_q);
    assert (gold.slot_used_q == gate.slot_used_q);
    assert (gold.slot_linked_q == gate.slot_linked_q);
    assert (gold.beat0_ready_q == gate.beat0_ready_q);
    assert (gold.beat1_ready_q == gate.beat1_ready_q);
    assert (gold.beat0_poison_q == gate.beat0_poison_q);
    assert (gold.beat1_poison_q == gate.beat1_poison_q);
    assert (gold.slot_error_q == gate.slot_error_q);
    assert (gold.r_mid_q == gate.r_mid_q);
    assert (gold.r_txn_q == gate.r_txn_q);
    assert (gold.r_slot_q == gate.r_slot_q);
    assert (gold.r_addr_q == gate.r_addr_q);
    assert (gold.r_left_q == gate.r_left_q);
    assert (gold.next_valid_q == gate.next_valid_q);
    assert (gold.next_txn_q == gate.next_txn_q);
    assert (gold.pend_q == gate.pend_q);
    assert (gold.pend_txn_q == gate.pend_txn_q);
    assert (gold.pend_id_q == gate.pend_id_q);
    assert (gold.pend_last_q == gate.pend_last_q);
    assert (gold.pend_error_q == gate.pend_error_q);
    assert (gold.pend_zero_q == gate.pend_zero_q);
    assert (gold.pend_lanes_q == gate.pend_lanes_q);
    assert (gold.txn_walked_q == gate.txn_walked_q);
    assert (gold.u_table.txn_valid == gate.u_table.txn_valid);
    assert (gold.u_table.txn_illegal == gate.u_table.txn_illegal);
    assert (gold.u_rq_fifo.read_ptr == gate.u_rq_fifo.read_ptr);
    assert (gold.u_rq_fifo.write_ptr == gate.u_rq_fifo.write_ptr);
    assert (gold.u_rq_fifo.count_q == gate.u_rq_fifo.count_q);
    assert (gold.u_rq_fifo.nonempty_q == gate.u_rq_fifo.nonempty_q);
    assert (gold.u_rq_fifo.full_q == gate.u_rq_fifo.full_q);
    assert (gold.u_r_out.read_ptr == gate.u_r_out.read_ptr);
    assert (gold.u_r_out.write_ptr == gate.u_r_out.write_ptr);
    assert (gold.u_r_out.count_q == gate.u_r_out.count_q);
    assert (gold.u_r_out.nonempty_q == gate.u_r_out.nonempty_q);
    assert (gold.u_r_out.full_q == gate.u_r_out.full_q);
    assert (gold.u_rob.bypass_mask_q == gate.u_rob.bypass_mask_q);
    assert (gold.u_rob.bypass_data_q == gate.u_rob.bypass_data_q);
    assert (gold.u_rob.g_array.rdata_q == gate.u_rob.g_array.rdata_q);
  end

  generate
    for (i = 0; i < TXNS; i = i + 1) begin : gen_txn_equal
      always @(*) begin
        assert (gold.first_slot_q[i] == gate.first_slot_q[i]);
        assert (gold.u_table.id_q[i] == gate.u_table.id_q[i]);
        assert (gold.u_table.addr_q[i] == gate.u_table.addr_q[i]);
        assert (gold.u_table.len_q[i] == gate.u_table.len_q[i]);
        assert (gold.u_table.size_q[i] == gate.u_table.size_q[i]);
        assert (gold.u_table.burst_q[i] == gate.u_table.burst_q[i]);
        assert (gold.u_table.older_q[i] == gate.u_table.older_q[i]);
      end
    end
    for (i = 0; i < SLOTS; i = i + 1) begin : gen_slot_equal
      always @(*) assert (gold.slot_next_q[i] == gate.slot_next_q[i]);
    end
    for (i = 0; i < ROB_ROWS; i = i + 1) begin : gen_rob_equal
      always @(*) assert (gold.u_rob.mem[i] == gate.u_rob.mem[i]);
    end
    for (i = 0; i < RQ_DEPTH; i = i + 1) begin : gen_rq_equal
      always @(*) assert (gold.u_rq_fifo.storage[i] == gate.u_rq_fifo.storage[i]);
    end
    for (i = 0; i < OUT_DEPTH; i = i + 1) begin : gen_out_equal
      always @(*) assert (gold.u_r_out.storage[i] == gate.u_r_out.storage[i]);
    end
  endgenerate

endmodule
