module yl2_bank_cov #(
    parameter BANK = 0
) (
    input clk,
    input rst_n,

    input        xb_req_valid,
    input [61:0] xb_req_hdr,
    input [31:0] xb_req_mask,
    input        xb_req_last,
    input        xb_evict_valid,
    input [61:0] xb_evict_hdr,
    input        xb_evict_last,
    input        xb_srsp_valid,
    input [46:0] xb_srsp_hdr,
    input        xb_srsp_last,
    input [ 8:0] bk_req_credit,
    input [ 7:0] bk_evict_credit,
    input        bk_snp_valid,
    input [ 7:0] bk_snp_targets,
    input [42:0] bk_snp_hdr,
    input        bk_gntd_valid,
    input [52:0] bk_gntd_hdr,
    input        bk_gntd_last,
    input        bk_gntn_valid,
    input [52:0] bk_gntn_hdr,
    input [ 5:0] bk_mshr_busy,

    input        bk_err_valid,
    input        bk_err_lost,
    input [ 3:0] bk_err_kind,
    input [14:0] tp_event,
    input [ 2:0] dt_evt_corr,
    input [ 2:0] dt_evt_uncorr,
    input        dt_err_valid,
    input        dt_err_uncorrectable,
    input [41:0] dt_err_line,

    input        tp_alloc_valid_t3,
    input [ 1:0] tp_alloc_kind_t3,
    input [41:0] tp_alloc_line_t3,
    input [ 3:0] tp_alloc_opcode_t3,
    input        tp_alloc_victim_t3,
    input [41:0] tp_alloc_victim_line_t3,
    input [14:0] tp_alloc_victim_dir_t3,
    input [ 5:0] ms_alloc_idx,
    input        tp_merge_valid_t3,
    input [ 5:0] tp_merge_idx_t3,
    input        ms_retire_valid,
    input [ 5:0] ms_retire_idx,
    input        mm_wb_avail,
    input        tp_wb_alloc_t3,
    input [ 4:0] mm_wb_free_idx,
    input        dt_wb_valid,
    input [ 4:0] dt_wb_idx,
    input        sn_wb_valid,
    input [ 4:0] sn_wb_idx,
    input        mm_wb_freed,

    input       cs_mnt_valid,
    input       bk_mnt_ready,
    input [2:0] cs_mnt_op,
    input       cs_mnt_by_way,
    input       bk_mnt_done,
    input       cs_flush_start,
    input       bk_flush_done,
    input       cs_scrub_tick,

    input       m_axi_rvalid,
    input       m_axi_rready,
    input [1:0] m_axi_rresp,
    input       m_axi_ruser,
    input       m_axi_bvalid,
    input       m_axi_bready,
    input [1:0] m_axi_bresp,
    input       m_axi_arvalid,
    input       m_axi_arready,
    input       m_axi_awvalid,
    input       m_axi_awready
);

  localparam [3:0] OPC_READ_SHARED = 4'd0;
  localparam [3:0] OPC_READ_UNIQUE = 4'd1;
  localparam [3:0] OPC_UPGRADE = 4'd2;
  localparam [3:0] OPC_WRITE_UNCACHED = 4'd6;
  localparam [1:0] KIND_MISS = 2'd0;
  localparam [3:0] SRC_IO = 4'd8;
  localparam SLOTS = 4;

  wire [41:0] req_line = xb_req_hdr[47:6];
  wire [3:0] req_opcode = xb_req_hdr[51:48];
  wire [3:0] req_source = xb_req_hdr[61:58];
  wire req_two_beats = xb_req_hdr[57];
  wire [41:0] srsp_line = xb_srsp_hdr[41:0];
  wire srsp_has_data = xb_srsp_hdr[43];

  // grants leaving the bank
  wire gntd_done = bk_gntd_valid && bk_gntd_last;
  wire [41:0] gntd_line = bk_gntd_hdr[41:0];
  wire [3:0] gntd_opcode = bk_gntd_hdr[45:42];
  wire [3:0] gntd_dest = bk_gntd_hdr[52:49];
  wire [41:0] gntn_line = bk_gntn_hdr[41:0];
  wire [3:0] gntn_opcode = bk_gntn_hdr[45:42];
  wire [3:0] gntn_dest = bk_gntn_hdr[52:49];

  function automatic logic granted(input [3:0] dest, input [41:0] line, input [3:0] opcode);
    return (gntd_done && gntd_dest == dest && gntd_line == line && gntd_opcode == opcode) ||
        (bk_gntn_valid && gntn_dest == dest && gntn_line == line && gntn_opcode == opcode);
  endfunction

  // upgrades waiting in the bank, per core
  logic [41:0] upgrade_line[0:7][0:SLOTS-1];
  logic upgrade_valid[0:7][0:SLOTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int core = 0; core < 8; core++)
        for (int slot = 0; slot < SLOTS; slot++) upgrade_valid[core][slot] <= 1'b0;
    end else begin
      logic placed;
      placed = 1'b0;
      for (int core = 0; core < 8; core++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (upgrade_valid[core][slot] && granted(4'(core), upgrade_line[core][slot], OPC_UPGRADE))
            upgrade_valid[core][slot] <= 1'b0;
          if (!placed && !upgrade_valid[core][slot] && xb_req_valid && req_opcode == OPC_UPGRADE &&
              req_source == 4'(core)) begin
            upgrade_valid[core][slot] <= 1'b1;
            upgrade_line[core][slot] <= req_line;
            placed = 1'b1;
          end
        end
      end
    end
  end

  // corner case: an inclusion victim whose line has an upgrade pending from a sharer
  logic victim_meets_upgrade;
  always @(*) begin
    victim_meets_upgrade = 1'b0;
    for (int core = 0; core < 8; core++)
      for (int slot = 0; slot < SLOTS; slot++)
        if (tp_alloc_valid_t3 && tp_alloc_kind_t3 == KIND_MISS && tp_alloc_victim_t3 &&
            tp_alloc_victim_dir_t3[3+core] && upgrade_valid[core][slot] &&
            upgrade_line[core][slot] == tp_alloc_victim_line_t3)
          victim_meets_upgrade = 1'b1;
  end

  corner_victim_with_upgrade :
  cover property (@(posedge clk) disable iff (!rst_n) victim_meets_upgrade);

  // I/O writes waiting in the bank, with whether they write part of the line
  logic [41:0] io_line[0:SLOTS-1];
  logic io_valid[0:SLOTS-1];
  logic io_partial[0:SLOTS-1];
  logic io_first_partial;
  logic io_in_message;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) io_valid[slot] <= 1'b0;
      io_in_message <= 1'b0;
      io_first_partial <= 1'b0;
    end else begin
      logic placed;
      logic partial;
      placed = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++)
        if (io_valid[slot] && granted(SRC_IO, io_line[slot], OPC_WRITE_UNCACHED)) io_valid[slot] <= 1'b0;
      if (xb_req_valid && req_source == SRC_IO && req_opcode == OPC_WRITE_UNCACHED) begin
        partial = (io_in_message && io_first_partial) || !req_two_beats || xb_req_mask != 32'hffff_ffff;
        io_in_message <= !xb_req_last;
        io_first_partial <= partial;
        if (xb_req_last) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (!placed && !io_valid[slot]) begin
              io_valid[slot] <= 1'b1;
              io_line[slot] <= req_line;
              io_partial[slot] <= partial;
              placed = 1'b1;
            end
          end
        end
      end
    end
  end

  // corner case: an I/O partial write to a line Modified in an L1, seen as the owner's dirty data
  logic io_meets_dirty_partial;
  logic io_meets_dirty_full;
  always @(*) begin
    io_meets_dirty_partial = 1'b0;
    io_meets_dirty_full = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (xb_srsp_valid && xb_srsp_last && srsp_has_data && io_valid[slot] && io_line[slot] == srsp_line) begin
        if (io_partial[slot]) io_meets_dirty_partial = 1'b1;
        else io_meets_dirty_full = 1'b1;
      end
    end
  end

  corner_io_partial_write_dirty_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) io_meets_dirty_partial);
  io_full_write_dirty_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) io_meets_dirty_full);

  // miss entries holding both a load and a store, and lines of such entries recently retired
  logic entry_load[0:32];
  logic entry_store[0:32];
  logic [41:0] entry_line[0:32];
  logic [41:0] merged_line[0:3];
  logic merged_valid[0:3];
  logic [1:0] merged_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < 33; entry++) begin
        entry_load[entry]  <= 1'b0;
        entry_store[entry] <= 1'b0;
      end
      for (int slot = 0; slot < 4; slot++) merged_valid[slot] <= 1'b0;
      merged_next <= 2'd0;
    end else begin
      if (ms_retire_valid) begin
        entry_load[ms_retire_idx]  <= 1'b0;
        entry_store[ms_retire_idx] <= 1'b0;
        if (entry_load[ms_retire_idx] && entry_store[ms_retire_idx]) begin
          merged_valid[merged_next] <= 1'b1;
          merged_line[merged_next] <= entry_line[ms_retire_idx];
          merged_next <= merged_next + 2'd1;
        end
      end
      if (tp_alloc_valid_t3 && tp_alloc_kind_t3 == KIND_MISS) begin
        entry_line[ms_alloc_idx]  <= tp_alloc_line_t3;
        entry_load[ms_alloc_idx]  <= tp_alloc_opcode_t3 == OPC_READ_SHARED;
        entry_store[ms_alloc_idx] <= tp_alloc_opcode_t3 == OPC_READ_UNIQUE || tp_alloc_opcode_t3 == OPC_UPGRADE;
      end
      if (tp_merge_valid_t3) begin
        if (tp_alloc_opcode_t3 == OPC_READ_SHARED) entry_load[tp_merge_idx_t3] <= 1'b1;
        if (tp_alloc_opcode_t3 == OPC_READ_UNIQUE || tp_alloc_opcode_t3 == OPC_UPGRADE)
          entry_store[tp_merge_idx_t3] <= 1'b1;
      end
    end
  end

  logic merged_line_corrected;
  logic merged_entry_formed;
  always @(*) begin
    merged_line_corrected = 1'b0;
    merged_entry_formed = 1'b0;
    for (int entry = 0; entry < 33; entry++) if (entry_load[entry] && entry_store[entry]) merged_entry_formed = 1'b1;
    if (dt_err_valid && !dt_err_uncorrectable) begin
      for (int slot = 0; slot < 4; slot++)
        if (merged_valid[slot] && merged_line[slot] == dt_err_line) merged_line_corrected = 1'b1;
      for (int entry = 0; entry < 33; entry++)
        if (entry_load[entry] && entry_store[entry] && entry_line[entry] == dt_err_line)
          merged_line_corrected = 1'b1;
    end
  end

  merged_load_and_store :
  cover property (@(posedge clk) disable iff (!rst_n) merged_entry_formed);
  corner_merged_fill_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) merged_line_corrected);

  // errors of every kind on every array and at the memory port
  tag_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) tp_event[9]);
  tag_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) tp_event[10]);
  state_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) tp_event[11]);
  state_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) tp_event[12]);
  data_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) dt_evt_corr != 3'd0);
  data_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) dt_evt_uncorr != 3'd0);
  data_corrected_and_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) dt_evt_corr != 3'd0 && dt_evt_uncorr != 3'd0);
  read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready && m_axi_rresp == 2'd2);
  read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready && m_axi_rresp == 2'd3);
  read_poisoned :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready && m_axi_ruser);
  write_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready && m_axi_bresp[1]);

  logic [3:0] err_kind_sample;
  covergroup bank_error_log_cg;
    cp_kind: coverpoint err_kind_sample {
      bins data_uncorrectable = {1};
      bins fatal = {3};
      bins write_response = {4};
      bins read_response = {5};
    }
  endgroup
  bank_error_log_cg error_log_cg = new;

  error_lost :
  cover property (@(posedge clk) disable iff (!rst_n) bk_err_valid && bk_err_lost);

  // snoops by kind and number of targets
  logic snoop_opcode_sample;
  logic [1:0] snoop_targets_sample;
  covergroup bank_snoop_cg;
    cp_opcode: coverpoint snoop_opcode_sample {
      bins invalidate = {0};
      bins downgrade = {1};
    }
    cp_targets: coverpoint snoop_targets_sample {
      bins one = {0};
      bins two_to_four = {1};
      bins five_to_seven = {2};
      bins eight = {3};
    }
    x_opcode_targets: cross cp_opcode, cp_targets;
  endgroup
  bank_snoop_cg snoop_cg = new;

  // maintenance operations
  logic [2:0] mnt_op_sample;
  logic mnt_by_way_sample;
  covergroup bank_maintenance_cg;
    cp_op: coverpoint mnt_op_sample {
      bins clean = {1};
      bins invalidate = {2};
      bins clean_invalidate = {3};
    }
    cp_by_way: coverpoint mnt_by_way_sample;
    x_op_form: cross cp_op, cp_by_way;
  endgroup
  bank_maintenance_cg maintenance_cg = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (bk_err_valid) begin
        err_kind_sample = bk_err_kind;
        error_log_cg.sample();
      end
      if (bk_snp_valid) begin
        int count;
        count = $countones(bk_snp_targets);
        snoop_opcode_sample = bk_snp_hdr[42];
        snoop_targets_sample = count == 1 ? 2'd0 : count <= 4 ? 2'd1 : count <= 7 ? 2'd2 : 2'd3;
        snoop_cg.sample();
      end
      if (cs_mnt_valid && bk_mnt_ready) begin
        mnt_op_sample = cs_mnt_op;
        mnt_by_way_sample = cs_mnt_by_way;
        maintenance_cg.sample();
      end
    end
  end

  maintenance_done :
  cover property (@(posedge clk) disable iff (!rst_n) bk_mnt_done);
  flush_started :
  cover property (@(posedge clk) disable iff (!rst_n) cs_flush_start);
  flush_done :
  cover property (@(posedge clk) disable iff (!rst_n) bk_flush_done);
  scrub_tick :
  cover property (@(posedge clk) disable iff (!rst_n) cs_scrub_tick);

  // pools of the bank: miss entries, writeback entries, input and eviction slots, buffer credits
  logic [4:0] wb_used;
  logic [2:0] req_used[0:8];
  logic [1:0] evict_used[0:7];
  wire [2:0] xb_evict_core = xb_evict_hdr[60:58];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_used <= 5'd0;
      for (int source = 0; source < 9; source++) req_used[source] <= 3'd0;
      for (int core = 0; core < 8; core++) evict_used[core] <= 2'd0;
    end else begin
      wb_used <= wb_used + 5'(tp_wb_alloc_t3) - 5'(mm_wb_freed);
      for (int source = 0; source < 9; source++)
        req_used[source] <= req_used[source] +
            3'(xb_req_valid && xb_req_last && req_source == 4'(source)) - 3'(bk_req_credit[source]);
      for (int core = 0; core < 8; core++)
        evict_used[core] <= evict_used[core] +
            2'(xb_evict_valid && xb_evict_last && xb_evict_core == 3'(core)) - 2'(bk_evict_credit[core]);
    end
  end

  logic [3:0] pool_sample;
  logic full_sample;
  covergroup bank_pool_cg;
    cp_pool: coverpoint pool_sample {
      bins miss_entries = {0};
      bins writeback_entries = {1};
      bins core_request_slots = {2};
      bins io_request_slots = {3};
      bins eviction_slots = {4};
    }
    cp_full: coverpoint full_sample {
      bins empty = {0};
      bins full = {1};
    }
    x_pool_full: cross cp_pool, cp_full;
  endgroup
  bank_pool_cg pool_cg = new;

  task automatic pool(input [3:0] which, input bit is_full);
    pool_sample = which;
    full_sample = is_full;
    pool_cg.sample();
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (bk_mshr_busy == 6'd0) pool(0, 0);
      if (bk_mshr_busy >= 6'd32) pool(0, 1);
      if (wb_used == 5'd0) pool(1, 0);
      if (!mm_wb_avail) pool(1, 1);
      for (int source = 0; source < 8; source++) begin
        if (req_used[source] == 3'd0) pool(2, 0);
        if (req_used[source] == 3'd4) pool(2, 1);
      end
      if (req_used[8] == 3'd0) pool(3, 0);
      if (req_used[8] == 3'd4) pool(3, 1);
      for (int core = 0; core < 8; core++) begin
        if (evict_used[core] == 2'd0) pool(4, 0);
        if (evict_used[core] == 2'd2) pool(4, 1);
      end
    end
  end

  // design review case: the array copy and the L1 copy of a victim reach its writeback entry in
  // either order
  logic [31:0] wb_array_seen;
  logic [31:0] wb_snoop_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_array_seen <= 32'd0;
      wb_snoop_seen <= 32'd0;
    end else begin
      if (dt_wb_valid) wb_array_seen[dt_wb_idx] <= 1'b1;
      if (sn_wb_valid) wb_snoop_seen[sn_wb_idx] <= 1'b1;
      if (tp_wb_alloc_t3) begin
        wb_array_seen[mm_wb_free_idx] <= 1'b0;
        wb_snoop_seen[mm_wb_free_idx] <= 1'b0;
      end
    end
  end

  review_victim_array_after_snoop_data :
  cover property (@(posedge clk) disable iff (!rst_n) dt_wb_valid && wb_snoop_seen[dt_wb_idx]);
  review_victim_snoop_data_after_array :
  cover property (@(posedge clk) disable iff (!rst_n) sn_wb_valid && wb_array_seen[sn_wb_idx]);
  review_dirty_victim_parks_for_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) !mm_wb_avail && tp_event[6]);

endmodule

// every bank is its own specialization through BANK, because with several instances of one
// specialization the simulator does not record the covergroup bins of each
bind yl2_bank yl2_bank_cov #(.BANK(BANK)) u_bank_cov (.*);
