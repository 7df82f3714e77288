module yl2_top_cov (
    input clk,
    input rst_n,

    input [  7:0] core_req_valid,
    input [  7:0] core_req_ready,
    input [ 31:0] core_req_opcode,
    input [383:0] core_req_addr,
    input [  7:0] core_req_last,
    input [  7:0] core_snp_valid,
    input [  7:0] core_snp_ready,
    input [  7:0] core_snp_opcode,
    input [335:0] core_snp_line,
    input [  7:0] core_srsp_valid,
    input [  7:0] core_srsp_ready,
    input [  7:0] core_srsp_state,
    input [  7:0] core_srsp_has_data,
    input [  7:0] core_srsp_poison,
    input [  7:0] core_srsp_last,
    input [  7:0] core_gnt_valid,
    input [  7:0] core_gnt_ready,
    input [335:0] core_gnt_line,
    input [ 31:0] core_gnt_opcode,
    input [ 15:0] core_gnt_state,
    input [  7:0] core_gnt_has_data,
    input [  7:0] core_gnt_error,
    input [  7:0] core_gnt_poison,
    input [  7:0] core_gnt_last,
    input [  7:0] core_ack_valid,
    input [  7:0] core_ack_ready,
    input [335:0] core_ack_line,

    input [3:0] cs_flush_start,
    input [3:0] bk_flush_done,

    input [47:0] s_axi_awaddr,
    input [ 7:0] s_axi_awlen,
    input [ 2:0] s_axi_awsize,
    input [ 1:0] s_axi_awburst,
    input        s_axi_awvalid,
    input        s_axi_awready,
    input [31:0] s_axi_wstrb,
    input        s_axi_wvalid,
    input        s_axi_wready,
    input [ 1:0] s_axi_bresp,
    input        s_axi_bvalid,
    input        s_axi_bready,
    input [47:0] s_axi_araddr,
    input [ 7:0] s_axi_arlen,
    input [ 2:0] s_axi_arsize,
    input [ 1:0] s_axi_arburst,
    input        s_axi_arvalid,
    input        s_axi_arready,
    input [ 1:0] s_axi_rresp,
    input        s_axi_rvalid,
    input        s_axi_rready,

    input        apb_psel,
    input        apb_penable,
    input        apb_pwrite,
    input [11:0] apb_paddr,
    input [31:0] apb_pwdata,
    input [ 3:0] apb_pstrb,
    input [31:0] apb_prdata,
    input        apb_pready,
    input        apb_pslverr,
    input        irq
);

  localparam [3:0] OPC_EVICT_CLEAN = 4'd3;
  localparam [3:0] OPC_EVICT_DIRTY = 4'd4;
  localparam EVICTS = 8;

  // core port handshakes
  wire [7:0] req_fire = core_req_valid & core_req_ready;
  wire [7:0] snp_fire = core_snp_valid & core_snp_ready;
  wire [7:0] srsp_fire = core_srsp_valid & core_srsp_ready;
  wire [7:0] gnt_fire = core_gnt_valid & core_gnt_ready;
  wire [7:0] ack_fire = core_ack_valid & core_ack_ready;

  int core_sample;
  logic [3:0] gnt_opcode;
  logic [1:0] gnt_state;
  logic gnt_data;
  logic gnt_error;
  logic gnt_poison;
  logic srsp_state;
  logic srsp_data;
  logic srsp_poison;
  logic snp_opcode;
  logic [3:0] req_opcode;

  covergroup top_grant_cg;
    cp_core: coverpoint core_sample {bins core[] = {[0 : 7]};}
    cp_opcode: coverpoint gnt_opcode {bins opcode[] = {[0 : 7]};}
    cp_state: coverpoint gnt_state {
      bins state_i = {0};
      bins state_s = {1};
      bins state_e = {2};
    }
    cp_data: coverpoint gnt_data;
    cp_error: coverpoint gnt_error;
    cp_poison: coverpoint gnt_poison;
    x_form: cross cp_opcode, cp_state, cp_data;
    x_opcode_poison: cross cp_opcode, cp_poison;
  endgroup

  covergroup top_request_cg;
    cp_core: coverpoint core_sample {bins core[] = {[0 : 7]};}
    cp_opcode: coverpoint req_opcode {bins opcode[] = {[0 : 7]};}
    x_core_opcode: cross cp_core, cp_opcode;
  endgroup

  covergroup top_snoop_cg;
    cp_core: coverpoint core_sample {bins core[] = {[0 : 7]};}
    cp_opcode: coverpoint snp_opcode {
      bins invalidate = {0};
      bins downgrade = {1};
    }
    x_core_opcode: cross cp_core, cp_opcode;
  endgroup

  covergroup top_srsp_cg;
    cp_state: coverpoint srsp_state {
      bins keep_i = {0};
      bins keep_s = {1};
    }
    cp_data: coverpoint srsp_data;
    cp_poison: coverpoint srsp_poison;
    x_response: cross cp_state, cp_data;
  endgroup

  top_grant_cg grant_cg = new;
  top_request_cg request_cg = new;
  top_snoop_cg snoop_cg = new;
  top_srsp_cg srsp_cg = new;

  // evictions in flight per core, for the snoop crossing an eviction
  logic [41:0] evict_line[0:7][0:EVICTS-1];
  logic evict_valid[0:7][0:EVICTS-1];
  logic evict_dirty[0:7][0:EVICTS-1];
  logic [7:0] snoop_meets_dirty;
  logic [7:0] snoop_meets_clean;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int core = 0; core < 8; core++)
        for (int slot = 0; slot < EVICTS; slot++) evict_valid[core][slot] <= 1'b0;
    end else begin
      for (int core = 0; core < 8; core++) begin
        logic [3:0] opcode;
        logic placed;
        opcode = core_req_opcode[4*core+:4];
        placed = 1'b0;
        if (req_fire[core] && core_req_last[core] &&
            (opcode == OPC_EVICT_CLEAN || opcode == OPC_EVICT_DIRTY)) begin
          for (int slot = 0; slot < EVICTS; slot++) begin
            if (!placed && !evict_valid[core][slot]) begin
              evict_valid[core][slot] <= 1'b1;
              evict_line[core][slot]  <= core_req_addr[48*core+6+:42];
              evict_dirty[core][slot] <= (opcode == OPC_EVICT_DIRTY);
              placed = 1'b1;
            end
          end
        end
        if (gnt_fire[core] && core_gnt_last[core]) begin
          for (int slot = 0; slot < EVICTS; slot++) begin
            if (evict_valid[core][slot] && evict_line[core][slot] == core_gnt_line[42*core+:42] &&
                (core_gnt_opcode[4*core+:4] == OPC_EVICT_CLEAN ||
                 core_gnt_opcode[4*core+:4] == OPC_EVICT_DIRTY))
              evict_valid[core][slot] <= 1'b0;
          end
        end
      end
    end
  end

  always @(*) begin
    snoop_meets_dirty = 8'd0;
    snoop_meets_clean = 8'd0;
    for (int core = 0; core < 8; core++) begin
      for (int slot = 0; slot < EVICTS; slot++) begin
        if (snp_fire[core] && evict_valid[core][slot] &&
            evict_line[core][slot] == core_snp_line[42*core+:42]) begin
          if (evict_dirty[core][slot]) snoop_meets_dirty[core] = 1'b1;
          else snoop_meets_clean[core] = 1'b1;
        end
      end
    end
  end

  // corner case: a snoop crossing an L1's dirty eviction of the same line
  corner_snoop_dirty_eviction :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_meets_dirty != 8'd0);
  corner_snoop_clean_eviction :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_meets_clean != 8'd0);

  // flush-all and reset under traffic
  logic flush_active;
  logic [3:0] flush_pending;
  logic [7:0] traffic_cycles;
  localparam FULL_TRAFFIC_CYCLES = 64;
  wire full_traffic = $countones(core_req_valid) >= 6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending  <= 4'd0;
      traffic_cycles <= 8'd0;
    end else begin
      flush_pending  <= (flush_pending | cs_flush_start) & ~bk_flush_done;
      traffic_cycles <= full_traffic ? (traffic_cycles == 8'hff ? traffic_cycles : traffic_cycles + 8'd1) :
          8'd0;
    end
  end
  assign flush_active = flush_pending != 4'd0;

  // the reset points sample the last cycle before the reset with the reset's own edge
  logic flush_before_reset = 1'b0;
  logic traffic_before_reset = 1'b0;
  always @(posedge clk) begin
    flush_before_reset   <= rst_n && flush_active;
    traffic_before_reset <= rst_n && traffic_cycles >= 8'(FULL_TRAFFIC_CYCLES);
  end

  corner_flush_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) flush_active && traffic_cycles >= 8'(FULL_TRAFFIC_CYCLES));
  corner_reset_under_traffic :
  cover property (@(posedge clk) !rst_n && traffic_before_reset);
  corner_reset_during_flush :
  cover property (@(posedge clk) !rst_n && flush_before_reset);
  corner_reset_during_flush_under_traffic :
  cover property (@(posedge clk) !rst_n && flush_before_reset && traffic_before_reset);

  // I/O bursts
  logic [1:0] io_burst;
  logic [2:0] io_size;
  logic [7:0] io_len;
  logic io_write;
  logic io_unaligned;
  logic io_crosses_page;
  logic [1:0] io_resp;

  covergroup top_io_burst_cg;
    cp_write: coverpoint io_write {
      bins read = {0};
      bins write = {1};
    }
    cp_burst: coverpoint io_burst {
      bins fixed = {0};
      bins incr = {1};
      bins wrap = {2};
      bins reserved = {3};
    }
    cp_size: coverpoint io_size {bins size[] = {[0 : 7]};}
    cp_len: coverpoint io_len {
      bins one = {0};
      bins two = {1};
      bins four = {3};
      bins eight = {7};
      bins sixteen = {15};
      bins other_short = {2, [4 : 6], [8 : 14]};
      bins long = {[16 : 254]};
      bins max = {255};
    }
    cp_unaligned: coverpoint io_unaligned;
    cp_crosses_page: coverpoint io_crosses_page;
    x_burst_size: cross cp_write, cp_burst, cp_size;
    x_burst_len: cross cp_write, cp_burst, cp_len;
  endgroup

  covergroup top_io_resp_cg;
    cp_write: coverpoint io_write {
      bins read = {0};
      bins write = {1};
    }
    cp_resp: coverpoint io_resp {
      bins okay = {0};
      bins slverr = {2};
    }
    x_resp: cross cp_write, cp_resp;
  endgroup

  top_io_burst_cg io_burst_cg = new;
  top_io_resp_cg io_resp_cg = new;

  function automatic logic crosses_page(input [47:0] addr, input [7:0] len, input [2:0] size);
    logic [47:0] last;
    last = ((addr >> size) << size) + ((48'(len) + 48'd1) << size) - 48'd1;
    return last[47:12] != addr[47:12];
  endfunction

  // register fields
  localparam FIELDS = 49;
  wire apb_done = apb_psel && apb_penable && apb_pready;
  wire apb_write_ok = apb_done && apb_pwrite && !apb_pslverr;
  wire apb_read_ok = apb_done && !apb_pwrite && !apb_pslverr;
  wire [31:0] strobe_bits = {{8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}};
  wire [31:0] written = apb_pwdata & strobe_bits;

  // offset, mask and kind (0 read back nonzero, 1 written nonzero) of every field
  logic [11:0] field_offset[0:FIELDS-1];
  logic [31:0] field_mask[0:FIELDS-1];
  logic field_written[0:FIELDS-1];
  initial begin
    int count;
    count = 0;
    `define YL2_COV_FIELD(OFFSET, MASK, WRITTEN) \
      begin field_offset[count] = OFFSET; field_mask[count] = MASK; field_written[count] = WRITTEN; \
        count++; end
    `YL2_COV_FIELD(12'h000, 32'hffff_ffff, 0)
    `YL2_COV_FIELD(12'h004, 32'h0000_001f, 0)
    `YL2_COV_FIELD(12'h004, 32'h0000_0100, 0)
    `YL2_COV_FIELD(12'h004, 32'h0000_0200, 0)
    `YL2_COV_FIELD(12'h004, 32'h0000_0400, 0)
    `YL2_COV_FIELD(12'h004, 32'h0000_0800, 0)
    `YL2_COV_FIELD(12'h008, 32'h0000_0001, 0)
    `YL2_COV_FIELD(12'h008, 32'h0000_0002, 0)
    `YL2_COV_FIELD(12'h008, 32'h0000_0004, 0)
    `YL2_COV_FIELD(12'h010, 32'h0003_ffff, 1)
    `YL2_COV_FIELD(12'h010, 32'h0003_ffff, 0)
    `YL2_COV_FIELD(12'h014, 32'h0000_ffff, 1)
    `YL2_COV_FIELD(12'h018, 32'h0000_ffff, 1)
    `YL2_COV_FIELD(12'h01c, 32'h0000_ffff, 1)
    `YL2_COV_FIELD(12'h020, 32'h0000_ffff, 1)
    `YL2_COV_FIELD(12'h014, 32'h0000_ffff, 0)
    `YL2_COV_FIELD(12'h030, 32'h0000_0001, 1)
    `YL2_COV_FIELD(12'h030, 32'h0000_00f0, 1)
    `YL2_COV_FIELD(12'h030, 32'h0000_3f00, 1)
    `YL2_COV_FIELD(12'h030, 32'h0000_3ff1, 0)
    `YL2_COV_FIELD(12'h040, 32'h0000_0001, 1)
    `YL2_COV_FIELD(12'h040, 32'h0000_0001, 0)
    `YL2_COV_FIELD(12'h044, 32'h00ff_ffff, 1)
    `YL2_COV_FIELD(12'h044, 32'h00ff_ffff, 0)
    `YL2_COV_FIELD(12'h050, 32'hffff_ffc0, 1)
    `YL2_COV_FIELD(12'h054, 32'h0000_ffff, 1)
    `YL2_COV_FIELD(12'h058, 32'h0000_0003, 1)
    `YL2_COV_FIELD(12'h058, 32'h0000_1ff0, 1)
    `YL2_COV_FIELD(12'h058, 32'h000f_0000, 1)
    `YL2_COV_FIELD(12'h05c, 32'h0000_0003, 1)
    `YL2_COV_FIELD(12'h05c, 32'h0000_0010, 1)
    `YL2_COV_FIELD(12'h070, 32'h0000_0001, 1)
    `YL2_COV_FIELD(12'h080, 32'h0000_0001, 0)
    `YL2_COV_FIELD(12'h080, 32'h0000_0002, 0)
    `YL2_COV_FIELD(12'h080, 32'h0000_0004, 0)
    `YL2_COV_FIELD(12'h080, 32'h0000_0008, 0)
    `YL2_COV_FIELD(12'h080, 32'h0000_0010, 0)
    `YL2_COV_FIELD(12'h080, 32'h0000_0020, 0)
    `YL2_COV_FIELD(12'h080, 32'h0000_0040, 0)
    `YL2_COV_FIELD(12'h080, 32'h0000_007f, 1)
    `YL2_COV_FIELD(12'h084, 32'h0000_007f, 1)
    `YL2_COV_FIELD(12'h090, 32'h0000_0001, 1)
    `YL2_COV_FIELD(12'h100, 32'h0000_0001, 0)
    `YL2_COV_FIELD(12'h100, 32'h0000_0002, 0)
    `YL2_COV_FIELD(12'h100, 32'h0000_00f0, 0)
    `YL2_COV_FIELD(12'h100, 32'hffff_3f00, 0)
    `YL2_COV_FIELD(12'h100, 32'h0000_0001, 1)
    `YL2_COV_FIELD(12'h104, 32'hffff_ffff, 0)
    `YL2_COV_FIELD(12'h10c, 32'h0000_01ff, 0)
    `undef YL2_COV_FIELD
  end

  int field_sample;
  int counter_sample;
  logic counter_high;
  logic [1:0] slverr_sample;

  covergroup top_field_cg;
    cp_field: coverpoint field_sample {bins field[] = {[0 : FIELDS - 1]};}
  endgroup

  covergroup top_counter_cg;
    cp_counter: coverpoint counter_sample {bins counter[] = {[0 : 59]};}
    cp_half: coverpoint counter_high;
    x_counter_half: cross cp_counter, cp_half;
  endgroup

  // 0 unmapped offset, 1 write to a read-only register, 2 command refused while busy
  covergroup top_slverr_cg;
    cp_kind: coverpoint slverr_sample {
      bins unmapped = {0};
      bins read_only = {1};
      bins busy = {2};
    }
  endgroup

  top_field_cg field_cg = new;
  top_counter_cg counter_cg = new;
  top_slverr_cg slverr_cg = new;

  function automatic logic mapped(input [11:0] offset);
    case (offset)
      12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h018, 12'h01c, 12'h020, 12'h030, 12'h040,
      12'h044, 12'h050, 12'h054, 12'h058, 12'h05c, 12'h070, 12'h080, 12'h084, 12'h090, 12'h100,
      12'h104, 12'h108, 12'h10c:
      return 1'b1;
      default: return offset >= 12'h200 && offset < 12'h400 && offset[6:0] < 7'h78 && offset[1:0] == 2'd0;
    endcase
  endfunction

  function automatic logic read_only(input [11:0] offset);
    return offset == 12'h000 || offset == 12'h004 || offset == 12'h008 ||
        (offset >= 12'h104 && offset <= 12'h10c) || offset >= 12'h200;
  endfunction

  // sampling
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < 8; core++) begin
        core_sample = core;
        if (req_fire[core] && core_req_last[core]) begin
          req_opcode = core_req_opcode[4*core+:4];
          request_cg.sample();
        end
        if (gnt_fire[core] && core_gnt_last[core]) begin
          gnt_opcode = core_gnt_opcode[4*core+:4];
          gnt_state  = core_gnt_state[2*core+:2];
          gnt_data   = core_gnt_has_data[core];
          gnt_error  = core_gnt_error[core];
          gnt_poison = core_gnt_poison[core];
          grant_cg.sample();
        end
        if (snp_fire[core]) begin
          snp_opcode = core_snp_opcode[core];
          snoop_cg.sample();
        end
        if (srsp_fire[core] && core_srsp_last[core]) begin
          srsp_state  = core_srsp_state[core];
          srsp_data   = core_srsp_has_data[core];
          srsp_poison = core_srsp_poison[core];
          srsp_cg.sample();
        end
      end

      if (s_axi_arvalid && s_axi_arready) begin
        io_write = 1'b0;
        io_burst = s_axi_arburst;
        io_size = s_axi_arsize;
        io_len = s_axi_arlen;
        io_unaligned = (s_axi_araddr[4:0] & ((5'd1 << s_axi_arsize) - 5'd1)) != 5'd0;
        io_crosses_page = crosses_page(s_axi_araddr, s_axi_arlen, s_axi_arsize);
        io_burst_cg.sample();
      end
      if (s_axi_awvalid && s_axi_awready) begin
        io_write = 1'b1;
        io_burst = s_axi_awburst;
        io_size = s_axi_awsize;
        io_len = s_axi_awlen;
        io_unaligned = (s_axi_awaddr[4:0] & ((5'd1 << s_axi_awsize) - 5'd1)) != 5'd0;
        io_crosses_page = crosses_page(s_axi_awaddr, s_axi_awlen, s_axi_awsize);
        io_burst_cg.sample();
      end
      if (s_axi_rvalid && s_axi_rready) begin
        io_write = 1'b0;
        io_resp  = s_axi_rresp;
        io_resp_cg.sample();
      end
      if (s_axi_bvalid && s_axi_bready) begin
        io_write = 1'b1;
        io_resp  = s_axi_bresp;
        io_resp_cg.sample();
      end

      for (int field = 0; field < FIELDS; field++) begin
        if (apb_paddr == field_offset[field] &&
            (field_written[field] ? apb_write_ok && (written & field_mask[field]) != 32'd0 :
                                    apb_read_ok && (apb_prdata & field_mask[field]) != 32'd0)) begin
          field_sample = field;
          field_cg.sample();
        end
      end
      if (apb_read_ok && apb_paddr >= 12'h200 && apb_paddr < 12'h400 && apb_paddr[6:0] < 7'h78) begin
        counter_sample = 15 * int'(apb_paddr[8:7]) + int'(apb_paddr[6:3]);
        counter_high = apb_paddr[2];
        counter_cg.sample();
      end
      if (apb_done && apb_pslverr) begin
        slverr_sample = !mapped(apb_paddr) ? 2'd0 : (apb_pwrite && read_only(apb_paddr)) ? 2'd1 : 2'd2;
        slverr_cg.sample();
      end
    end
  end

  // design review cases: a request accepted in the first cycle of ready after reset, and a snoop
  // delivered shortly after the acknowledgement it waited for
  logic ready_seen;
  logic [41:0] acked_line[0:7];
  logic [3:0] acked_age[0:7];
  logic [7:0] snoop_after_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen <= 1'b0;
      for (int core = 0; core < 8; core++) acked_age[core] <= 4'd0;
    end else begin
      if (core_req_ready != 8'd0) ready_seen <= 1'b1;
      for (int core = 0; core < 8; core++) begin
        if (ack_fire[core]) begin
          acked_line[core] <= core_ack_line[42*core+:42];
          acked_age[core]  <= 4'd8;
        end else if (acked_age[core] != 4'd0) begin
          acked_age[core] <= acked_age[core] - 4'd1;
        end
      end
    end
  end

  always @(*) begin
    for (int core = 0; core < 8; core++)
      snoop_after_ack[core] = snp_fire[core] && acked_age[core] != 4'd0 &&
          core_snp_line[42*core+:42] == acked_line[core];
  end

  review_first_access_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) !ready_seen && req_fire != 8'd0);
  review_snoop_after_acknowledge :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_after_ack != 8'd0);

  irq_raised :
  cover property (@(posedge clk) disable iff (!rst_n) irq);
  ack_taken :
  cover property (@(posedge clk) disable iff (!rst_n) ack_fire != 8'd0);

endmodule

bind yl2_top yl2_top_cov u_top_cov (.*);
