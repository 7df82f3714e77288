`timescale 1ns / 1ps

module tb_top;

  import tb_pkg::*;

  parameter int SETS = 512;
  parameter int PREF_EN = 1;
  parameter int PART_EN = 1;
  parameter int AMO_EN = 1;
  parameter int IOP_EN = 1;

  localparam int SET_BITS = $clog2(SETS);
  localparam int TAG_BITS = 40 - SET_BITS;
  localparam int DIR_BITS = 15;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic irq;

  always #1 clk = ~clk;

  // core ports
  logic [CORES-1:0] core_req_valid;
  logic [CORES-1:0] core_req_ready;
  logic [CORES*4-1:0] core_req_opcode;
  logic [CORES*48-1:0] core_req_addr;
  logic [CORES*4-1:0] core_req_amo_op;
  logic [CORES-1:0] core_req_amo_size;
  logic [CORES-1:0] core_req_two_beats;
  logic [CORES*256-1:0] core_req_data;
  logic [CORES*32-1:0] core_req_mask;
  logic [CORES-1:0] core_req_poison;
  logic [CORES-1:0] core_req_last;
  logic [CORES-1:0] core_snp_valid;
  logic [CORES-1:0] core_snp_ready;
  logic [CORES-1:0] core_snp_opcode;
  logic [CORES*42-1:0] core_snp_line;
  logic [CORES-1:0] core_srsp_valid;
  logic [CORES-1:0] core_srsp_ready;
  logic [CORES*42-1:0] core_srsp_line;
  logic [CORES-1:0] core_srsp_state;
  logic [CORES-1:0] core_srsp_has_data;
  logic [CORES*256-1:0] core_srsp_data;
  logic [CORES-1:0] core_srsp_poison;
  logic [CORES-1:0] core_srsp_last;
  logic [CORES-1:0] core_gnt_valid;
  logic [CORES-1:0] core_gnt_ready;
  logic [CORES*42-1:0] core_gnt_line;
  logic [CORES*4-1:0] core_gnt_opcode;
  logic [CORES*2-1:0] core_gnt_state;
  logic [CORES-1:0] core_gnt_has_data;
  logic [CORES-1:0] core_gnt_error;
  logic [CORES*256-1:0] core_gnt_data;
  logic [CORES-1:0] core_gnt_poison;
  logic [CORES-1:0] core_gnt_last;
  logic [CORES-1:0] core_ack_valid;
  logic [CORES-1:0] core_ack_ready;
  logic [CORES*42-1:0] core_ack_line;
  logic [CORES-1:0] core_busy;

  // memory masters
  logic [BANKS*5-1:0] m_axi_awid;
  logic [BANKS*48-1:0] m_axi_awaddr;
  logic [BANKS*8-1:0] m_axi_awlen;
  logic [BANKS*3-1:0] m_axi_awsize;
  logic [BANKS*2-1:0] m_axi_awburst;
  logic [BANKS*4-1:0] m_axi_awcache;
  logic [BANKS*3-1:0] m_axi_awprot;
  logic [BANKS-1:0] m_axi_awvalid;
  logic [BANKS-1:0] m_axi_awready;
  logic [BANKS*256-1:0] m_axi_wdata;
  logic [BANKS*32-1:0] m_axi_wstrb;
  logic [BANKS-1:0] m_axi_wlast;
  logic [BANKS-1:0] m_axi_wuser;
  logic [BANKS-1:0] m_axi_wvalid;
  logic [BANKS-1:0] m_axi_wready;
  logic [BANKS*5-1:0] m_axi_bid;
  logic [BANKS*2-1:0] m_axi_bresp;
  logic [BANKS-1:0] m_axi_bvalid;
  logic [BANKS-1:0] m_axi_bready;
  logic [BANKS*5-1:0] m_axi_arid;
  logic [BANKS*48-1:0] m_axi_araddr;
  logic [BANKS*8-1:0] m_axi_arlen;
  logic [BANKS*3-1:0] m_axi_arsize;
  logic [BANKS*2-1:0] m_axi_arburst;
  logic [BANKS*4-1:0] m_axi_arcache;
  logic [BANKS*3-1:0] m_axi_arprot;
  logic [BANKS-1:0] m_axi_arvalid;
  logic [BANKS-1:0] m_axi_arready;
  logic [BANKS*5-1:0] m_axi_rid;
  logic [BANKS*256-1:0] m_axi_rdata;
  logic [BANKS*2-1:0] m_axi_rresp;
  logic [BANKS-1:0] m_axi_rlast;
  logic [BANKS-1:0] m_axi_ruser;
  logic [BANKS-1:0] m_axi_rvalid;
  logic [BANKS-1:0] m_axi_rready;

  // I/O port
  logic [3:0] s_axi_awid;
  logic [47:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awvalid;
  logic [255:0] s_axi_wdata;
  logic [31:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  logic s_axi_bready;
  logic [3:0] s_axi_arid;
  logic [47:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arvalid;
  logic s_axi_rready;
  logic io_busy;
  logic s_axi_awready;
  logic s_axi_wready;
  logic [3:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_arready;
  logic [3:0] s_axi_rid;
  logic [255:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;

  // APB port
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  yl2_top #(
      .SETS(SETS),
      .PREF_EN(PREF_EN),
      .PART_EN(PART_EN),
      .AMO_EN(AMO_EN),
      .IOP_EN(IOP_EN)
  ) u_top (
      .clk(clk),
      .rst_n(rst_n),
      .irq(irq),
      .core_req_valid(core_req_valid),
      .core_req_ready(core_req_ready),
      .core_req_opcode(core_req_opcode),
      .core_req_addr(core_req_addr),
      .core_req_amo_op(core_req_amo_op),
      .core_req_amo_size(core_req_amo_size),
      .core_req_two_beats(core_req_two_beats),
      .core_req_data(core_req_data),
      .core_req_mask(core_req_mask),
      .core_req_poison(core_req_poison),
      .core_req_last(core_req_last),
      .core_snp_valid(core_snp_valid),
      .core_snp_ready(core_snp_ready),
      .core_snp_opcode(core_snp_opcode),
      .core_snp_line(core_snp_line),
      .core_srsp_valid(core_srsp_valid),
      .core_srsp_ready(core_srsp_ready),
      .core_srsp_line(core_srsp_line),
      .core_srsp_state(core_srsp_state),
      .core_srsp_has_data(core_srsp_has_data),
      .core_srsp_data(core_srsp_data),
      .core_srsp_poison(core_srsp_poison),
      .core_srsp_last(core_srsp_last),
      .core_gnt_valid(core_gnt_valid),
      .core_gnt_ready(core_gnt_ready),
      .core_gnt_line(core_gnt_line),
      .core_gnt_opcode(core_gnt_opcode),
      .core_gnt_state(core_gnt_state),
      .core_gnt_has_data(core_gnt_has_data),
      .core_gnt_error(core_gnt_error),
      .core_gnt_data(core_gnt_data),
      .core_gnt_poison(core_gnt_poison),
      .core_gnt_last(core_gnt_last),
      .core_ack_valid(core_ack_valid),
      .core_ack_ready(core_ack_ready),
      .core_ack_line(core_ack_line),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_ruser(m_axi_ruser),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr)
  );

  // L1 models
  for (genvar c = 0; c < CORES; c++) begin : gen_l1
    tb_l1 u_l1 (
        .core_id(c),
        .clk(clk),
        .rst_n(rst_n),
        .req_valid(core_req_valid[c]),
        .req_ready(core_req_ready[c]),
        .req_opcode(core_req_opcode[c*4+:4]),
        .req_addr(core_req_addr[c*48+:48]),
        .req_amo_op(core_req_amo_op[c*4+:4]),
        .req_amo_size(core_req_amo_size[c]),
        .req_two_beats(core_req_two_beats[c]),
        .req_data(core_req_data[c*256+:256]),
        .req_mask(core_req_mask[c*32+:32]),
        .req_poison(core_req_poison[c]),
        .req_last(core_req_last[c]),
        .snp_valid(core_snp_valid[c]),
        .snp_ready(core_snp_ready[c]),
        .snp_opcode(core_snp_opcode[c]),
        .snp_line(core_snp_line[c*42+:42]),
        .srsp_valid(core_srsp_valid[c]),
        .srsp_ready(core_srsp_ready[c]),
        .srsp_line(core_srsp_line[c*42+:42]),
        .srsp_state(core_srsp_state[c]),
        .srsp_has_data(core_srsp_has_data[c]),
        .srsp_data(core_srsp_data[c*256+:256]),
        .srsp_poison(core_srsp_poison[c]),
        .srsp_last(core_srsp_last[c]),
        .gnt_valid(core_gnt_valid[c]),
        .gnt_ready(core_gnt_ready[c]),
        .gnt_line(core_gnt_line[c*42+:42]),
        .gnt_opcode(core_gnt_opcode[c*4+:4]),
        .gnt_state(core_gnt_state[c*2+:2]),
        .gnt_has_data(core_gnt_has_data[c]),
        .gnt_error(core_gnt_error[c]),
        .gnt_data(core_gnt_data[c*256+:256]),
        .gnt_poison(core_gnt_poison[c]),
        .gnt_last(core_gnt_last[c]),
        .ack_valid(core_ack_valid[c]),
        .ack_ready(core_ack_ready[c]),
        .ack_line(core_ack_line[c*42+:42]),
        .busy(core_busy[c])
    );
  end

  // memories
  for (genvar b = 0; b < BANKS; b++) begin : gen_mem
    tb_axi_mem u_mem (
        .bank_id(b),
        .clk(clk),
        .rst_n(rst_n),
        .awid(m_axi_awid[b*5+:5]),
        .awaddr(m_axi_awaddr[b*48+:48]),
        .awlen(m_axi_awlen[b*8+:8]),
        .awsize(m_axi_awsize[b*3+:3]),
        .awburst(m_axi_awburst[b*2+:2]),
        .awcache(m_axi_awcache[b*4+:4]),
        .awprot(m_axi_awprot[b*3+:3]),
        .awvalid(m_axi_awvalid[b]),
        .awready(m_axi_awready[b]),
        .wdata(m_axi_wdata[b*256+:256]),
        .wstrb(m_axi_wstrb[b*32+:32]),
        .wlast(m_axi_wlast[b]),
        .wuser(m_axi_wuser[b]),
        .wvalid(m_axi_wvalid[b]),
        .wready(m_axi_wready[b]),
        .bid(m_axi_bid[b*5+:5]),
        .bresp(m_axi_bresp[b*2+:2]),
        .bvalid(m_axi_bvalid[b]),
        .bready(m_axi_bready[b]),
        .arid(m_axi_arid[b*5+:5]),
        .araddr(m_axi_araddr[b*48+:48]),
        .arlen(m_axi_arlen[b*8+:8]),
        .arsize(m_axi_arsize[b*3+:3]),
        .arburst(m_axi_arburst[b*2+:2]),
        .arcache(m_axi_arcache[b*4+:4]),
        .arprot(m_axi_arprot[b*3+:3]),
        .arvalid(m_axi_arvalid[b]),
        .arready(m_axi_arready[b]),
        .rid(m_axi_rid[b*5+:5]),
        .rdata(m_axi_rdata[b*256+:256]),
        .rresp(m_axi_rresp[b*2+:2]),
        .rlast(m_axi_rlast[b]),
        .ruser(m_axi_ruser[b]),
        .rvalid(m_axi_rvalid[b]),
        .rready(m_axi_rready[b])
    );
  end

  // I/O master
  tb_io #(
      .IOP_EN(IOP_EN)
  ) u_io (
      .clk(clk),
      .rst_n(rst_n),
      .awid(s_axi_awid),
      .awaddr(s_axi_awaddr),
      .awlen(s_axi_awlen),
      .awsize(s_axi_awsize),
      .awburst(s_axi_awburst),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .wdata(s_axi_wdata),
      .wstrb(s_axi_wstrb),
      .wlast(s_axi_wlast),
      .wvalid(s_axi_wvalid),
      .wready(s_axi_wready),
      .bid(s_axi_bid),
      .bresp(s_axi_bresp),
      .bvalid(s_axi_bvalid),
      .bready(s_axi_bready),
      .arid(s_axi_arid),
      .araddr(s_axi_araddr),
      .arlen(s_axi_arlen),
      .arsize(s_axi_arsize),
      .arburst(s_axi_arburst),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .rid(s_axi_rid),
      .rdata(s_axi_rdata),
      .rresp(s_axi_rresp),
      .rlast(s_axi_rlast),
      .rvalid(s_axi_rvalid),
      .rready(s_axi_rready),
      .busy(io_busy)
  );

  // APB master
  tb_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .paddr(apb_paddr),
      .pwdata(apb_pwdata),
      .pstrb(apb_pstrb),
      .pprot(apb_pprot),
      .prdata(apb_prdata),
      .pready(apb_pready),
      .pslverr(apb_pslverr)
  );

  // memory reads against the requests seen
  tb_mem_check #(
      .PREF_EN(PREF_EN)
  ) u_mem_check (
      .clk(clk),
      .core_req_valid(core_req_valid),
      .core_req_ready(core_req_ready),
      .core_req_opcode(core_req_opcode),
      .core_req_addr(core_req_addr),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready)
  );

  // request ages against the end-to-end bound
  tb_age_check u_age_check (.*);

  // cycle count, stepped on the falling edge so every model sees one value per cycle
  longint cycle_count = 0;
  int idle_cycles = 0;
  longint last_grant_cycle = 0;
  longint max_cycles = 2_000_000;
  longint hang_cycles = 20_000;
  string test_name = "";
  bit failing = 1'b0;
  longint fail_cycle = 0;
  bit backdoor_on = 1'b1;

  // shared helpers are static class methods, compiled once, because Verilator copies a module
  // task into every test's coroutine at every call site. module functions of the same names
  // forward the calls.
  class tb_util;

    static function void memory_knobs(input int bank, input int read_latency,
                                      input int ready_pct, input bit reorder, input bit hold_b);
      case (bank)
        0: begin
          gen_mem[0].u_mem.read_latency = read_latency;
          gen_mem[0].u_mem.ready_pct = ready_pct;
          gen_mem[0].u_mem.reorder = reorder;
          gen_mem[0].u_mem.hold_b = hold_b;
        end
        1: begin
          gen_mem[1].u_mem.read_latency = read_latency;
          gen_mem[1].u_mem.ready_pct = ready_pct;
          gen_mem[1].u_mem.reorder = reorder;
          gen_mem[1].u_mem.hold_b = hold_b;
        end
        2: begin
          gen_mem[2].u_mem.read_latency = read_latency;
          gen_mem[2].u_mem.ready_pct = ready_pct;
          gen_mem[2].u_mem.reorder = reorder;
          gen_mem[2].u_mem.hold_b = hold_b;
        end
        default: begin
          gen_mem[3].u_mem.read_latency = read_latency;
          gen_mem[3].u_mem.ready_pct = ready_pct;
          gen_mem[3].u_mem.reorder = reorder;
          gen_mem[3].u_mem.hold_b = hold_b;
        end
      endcase
    endfunction

    static function void memory_hold_b(input int bank, input bit hold);
      case (bank)
        0: gen_mem[0].u_mem.hold_b = hold;
        1: gen_mem[1].u_mem.hold_b = hold;
        2: gen_mem[2].u_mem.hold_b = hold;
        default: gen_mem[3].u_mem.hold_b = hold;
      endcase
    endfunction

    static function bit memory_idle();
      return gen_mem[0].u_mem.idle() && gen_mem[1].u_mem.idle() && gen_mem[2].u_mem.idle() &&
          gen_mem[3].u_mem.idle();
    endfunction

    static function void memory_line(input logic [41:0] line, output logic [511:0] data,
                                     output logic [1:0] poison);
      logic [47:0] addr0;
      logic [47:0] addr1;
      addr0 = {line, 6'd0};
      addr1 = {line, 6'd32};
      case (int'(line[1:0]))
        0: begin
          data   = {gen_mem[0].u_mem.peek_beat(addr1), gen_mem[0].u_mem.peek_beat(addr0)};
          poison = {gen_mem[0].u_mem.peek_poison(addr1), gen_mem[0].u_mem.peek_poison(addr0)};
        end
        1: begin
          data   = {gen_mem[1].u_mem.peek_beat(addr1), gen_mem[1].u_mem.peek_beat(addr0)};
          poison = {gen_mem[1].u_mem.peek_poison(addr1), gen_mem[1].u_mem.peek_poison(addr0)};
        end
        2: begin
          data   = {gen_mem[2].u_mem.peek_beat(addr1), gen_mem[2].u_mem.peek_beat(addr0)};
          poison = {gen_mem[2].u_mem.peek_poison(addr1), gen_mem[2].u_mem.peek_poison(addr0)};
        end
        default: begin
          data   = {gen_mem[3].u_mem.peek_beat(addr1), gen_mem[3].u_mem.peek_beat(addr0)};
          poison = {gen_mem[3].u_mem.peek_poison(addr1), gen_mem[3].u_mem.peek_poison(addr0)};
        end
      endcase
    endfunction

    static task finish(input bit pass, input string reason);
      gen_l1[0].u_l1.report();
      gen_l1[1].u_l1.report();
      gen_l1[2].u_l1.report();
      gen_l1[3].u_l1.report();
      gen_l1[4].u_l1.report();
      gen_l1[5].u_l1.report();
      gen_l1[6].u_l1.report();
      gen_l1[7].u_l1.report();
      if (pass) $display("TEST %s seed %0d cycles %0d PASS", test_name, seed, cycle_count);
      else $display("TEST %s seed %0d cycles %0d FAIL (%s)", test_name, seed, cycle_count, reason);
      $finish;
    endtask

    static function void dump_pending();
      for (int core = 0; core < CORES; core++)
      $display("  core %0d: commands %0d", core, cmd_queue[core].size());
      gen_l1[0].u_l1.dump();
      gen_l1[1].u_l1.dump();
      gen_l1[2].u_l1.dump();
      gen_l1[3].u_l1.dump();
      gen_l1[4].u_l1.dump();
      gen_l1[5].u_l1.dump();
      gen_l1[6].u_l1.dump();
      gen_l1[7].u_l1.dump();
    endfunction

    static task run_cycles(input int count);
      repeat (count) @(posedge clk);
    endtask

    // A request pushed at a falling edge raises busy one edge later, and idle_cycles clears on
    // the edge after that, so the count is read only from the third edge on.
    static task wait_idle(input int quiet);
      repeat (3) @(posedge clk);
      while (idle_cycles < quiet) @(posedge clk);
    endtask

    static task wait_core(input int core);
      repeat (2) @(posedge clk);
      while (core_busy[core]) @(posedge clk);
    endtask

    // every line an L1 holds is in the L2 with its sharer bit set, and its owner if E or M
    static function void check_inclusion(input string where);
      int lines;
      if (!backdoor_on) return;
      lines = yl2_ref_line_count();
      for (int index = 0; index < lines; index++) begin
        logic [41:0] line;
        bit found;
        int way;
        logic [DIR_BITS-1:0] dir;
        line  = 42'(yl2_ref_line_at(index));
        found = dir_lookup(line, way, dir);
        for (int core = 0; core < CORES; core++) begin
          int state;
          state = yl2_ref_l1_state(core, longint'(line));
          if (state == ST_I) continue;
          if (!found)
            yl2_ref_fail(core, longint'({line, 6'd0}), $sformatf(
                         "%s: line held in an L1 is not in the L2", where));
          else if (!dir[3+core])
            yl2_ref_fail(core, longint'({line, 6'd0}), $sformatf(
                         "%s: sharer bit clear for a core holding the line (dir %h)", where, dir));
          else if (state >= ST_E && (!dir[14] || int'(dir[13:11]) != core))
            yl2_ref_fail(core, longint'({line, 6'd0}), $sformatf(
                         "%s: owner not recorded for a core holding E or M (dir %h)", where, dir));
        end
      end
    endfunction

    // directory of one line against the grant table
    static function void check_dir(input logic [47:0] addr, input logic [7:0] sharers,
                                   input int owner, input int dirty, input string what);
      bit found;
      int way;
      logic [DIR_BITS-1:0] dir;
      if (!backdoor_on) return;
      found = dir_lookup(addr[47:6], way, dir);
      if (!found) begin
        yl2_ref_fail(-1, longint'(addr), $sformatf("%s: line not in the L2", what));
        return;
      end
      if (dir[10:3] != sharers)
        yl2_ref_fail(-1, longint'(addr), $sformatf(
                     "%s: sharers %b, expected %b", what, dir[10:3], sharers));
      if (owner < 0 && dir[14])
        yl2_ref_fail(-1, longint'(addr), $sformatf(
                     "%s: owner %0d set, expected none", what, dir[13:11]));
      if (owner >= 0 && (!dir[14] || int'(dir[13:11]) != owner))
        yl2_ref_fail(
            -1, longint'(addr), $sformatf(
            "%s: owner valid %0d core %0d, expected core %0d", what, dir[14], dir[13:11], owner));
      if (dirty >= 0 && int'(dir[2]) != dirty)
        yl2_ref_fail(-1, longint'(addr), $sformatf(
                     "%s: dirty %0d, expected %0d", what, dir[2], dirty));
    endfunction

    // memory plus the L2's dirty lines against the reference, after every L1 is flushed
    static function void check_final();
      int lines;
      lines = yl2_ref_line_count();
      for (int index = 0; index < lines; index++) begin
        logic [41:0] line;
        logic [511:0] data;
        logic [1:0] poison;
        bit found;
        int way;
        logic [DIR_BITS-1:0] dir;
        line  = 42'(yl2_ref_line_at(index));
        found = backdoor_on && dir_lookup(line, way, dir);
        if (found && dir[10:3] != '0)
          yl2_ref_fail(-1, longint'({line, 6'd0}), $sformatf(
                       "after the flush sharers %b remain", dir[10:3]));
        if (found && dir[14])
          yl2_ref_fail(-1, longint'({line, 6'd0}), "after the flush an owner remains");
        if (found) begin
          data = data_line(line, way);
          yl2_ref_final(longint'(line), data, 0, 0, dir[2] ? "L2 dirty line" : "L2 clean line");
        end
        if (!found || !dir[2]) begin
          memory_line(line, data, poison);
          yl2_ref_final(longint'(line), data, int'(poison), found ? 2 : 1, "memory");
        end
      end
    endfunction

    // every line the test touched is read once more without allocation
    static task sweep_reads();
      int lines;
      lines = yl2_ref_line_count();
      for (int index = 0; index < lines; index++)
        push(index % CORES, CMD_READ_UNCACHED, {42'(yl2_ref_line_at(index)), 6'd0});
      wait_idle(32);
    endtask

    static task end_of_test();
      random_all(1'b0);
      wait_idle(64);
      check_inclusion("end of test");
      for (int core = 0; core < CORES; core++) push(core, CMD_FLUSH, '0);
      wait_idle(64);
      sweep_reads();
      wait_idle(64);
      check_final();
      run_cycles(4);
      finish(yl2_ref_errors() == 0, "reference model");
    endtask

    static task checkpoint();
      random_all(1'b0);
      wait_idle(32);
      check_inclusion("idle point");
      random_all(1'b1);
    endtask

    // agents' own methods, compiled once here
    static task apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, input logic [2:0] prot,
                           output logic [31:0] rdata, output bit error);
      u_apb.access(write, addr, data, strb, prot, rdata, error);
    endtask

    static function int io_push_read(input int id, input logic [47:0] addr, input int len,
                                     input int size, input logic [1:0] burst);
      return u_io.push_read(id, addr, len, size, burst);
    endfunction

    static function int io_push_write(input int id, input logic [47:0] addr, input int len,
                                      input int size, input logic [1:0] burst,
                                      input int strobe_mode);
      return u_io.push_write(id, addr, len, size, burst, strobe_mode);
    endfunction

  endclass

  // back door into the directory and data arrays
  `include "tb_backdoor.svh"

  // inclusion at every grant and eviction (+incl_check)
  `include "tb_incl_check.svh"

  always @(negedge clk) begin
    cycle_count++;
    tb_pkg::cycle = cycle_count;
    yl2_ref_cycle(cycle_count);
  end

  function automatic bit ports_quiet();
    return core_busy == '0 && core_req_valid == '0 && core_snp_valid == '0 &&
        core_srsp_valid == '0 && core_gnt_valid == '0 && core_ack_valid == '0 &&
        m_axi_arvalid == '0 && m_axi_awvalid == '0 && m_axi_wvalid == '0 &&
        m_axi_rvalid == '0 && m_axi_bvalid == '0 && memory_idle();
  endfunction

  always @(posedge clk) begin
    if (!rst_n) idle_cycles <= 0;
    else if (ports_quiet()) idle_cycles <= idle_cycles + 1;
    else idle_cycles <= 0;
    if ((core_gnt_valid & core_gnt_ready) != '0 || core_busy == '0) last_grant_cycle <= cycle_count;
  end

  // watchdogs and early stop
  always @(posedge clk) begin
    if (cycle_count > max_cycles) begin
      $display("ERROR seed %0d cycle %0d: watchdog, test still running", seed, cycle_count);
      finish(1'b0, "watchdog");
    end
    if (rst_n && cycle_count - last_grant_cycle > hang_cycles) begin
      $display("ERROR seed %0d cycle %0d: no grant for %0d cycles, cores busy %b", seed,
               cycle_count, hang_cycles, core_busy);
      dump_pending();
      finish(1'b0, "hang");
    end
    if (!failing && yl2_ref_errors() > 0) begin
      failing = 1'b1;
      fail_cycle = cycle_count;
    end
    if (failing && cycle_count > fail_cycle + 20) finish(1'b0, "reference model");
  end

  // forwarding to the helpers
  function automatic void memory_knobs(input int bank, input int read_latency, input int ready_pct,
                                       input bit reorder, input bit hold_b);
    tb_util::memory_knobs(bank, read_latency, ready_pct, reorder, hold_b);
  endfunction

  function automatic void memory_hold_b(input int bank, input bit hold);
    tb_util::memory_hold_b(bank, hold);
  endfunction

  function automatic bit memory_idle();
    return tb_util::memory_idle();
  endfunction

  function automatic void memory_line(input logic [41:0] line, output logic [511:0] data,
                                      output logic [1:0] poison);
    tb_util::memory_line(line, data, poison);
  endfunction

  task automatic finish(input bit pass, input string reason);
    tb_util::finish(pass, reason);
  endtask

  function automatic void dump_pending();
    tb_util::dump_pending();
  endfunction

  task automatic run_cycles(input int count);
    tb_util::run_cycles(count);
  endtask

  task automatic wait_idle(input int quiet);
    tb_util::wait_idle(quiet);
  endtask

  task automatic wait_core(input int core);
    tb_util::wait_core(core);
  endtask

  function automatic void random_all(input bit on);
    for (int core = 0; core < CORES; core++) random_on[core] = on;
  endfunction

  function automatic logic [47:0] address(input int bank, input int set, input longint tag,
                                          input int word);
    return {make_line(bank, set, tag, SET_BITS), 3'(word), 3'd0};
  endfunction

  function automatic void check_inclusion(input string where);
    tb_util::check_inclusion(where);
  endfunction

  function automatic void check_dir(input logic [47:0] addr, input logic [7:0] sharers,
                                    input int owner, input int dirty, input string what);
    tb_util::check_dir(addr, sharers, owner, dirty, what);
  endfunction

  function automatic void check_final();
    tb_util::check_final();
  endfunction

  task automatic sweep_reads();
    tb_util::sweep_reads();
  endtask

  task automatic end_of_test();
    tb_util::end_of_test();
  endtask

  task automatic checkpoint();
    tb_util::checkpoint();
  endtask

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input logic [2:0] prot,
                            output logic [31:0] rdata, output bit error);
    tb_util::apb_access(write, addr, data, strb, prot, rdata, error);
  endtask

  function automatic int io_push_read(input int id, input logic [47:0] addr, input int len,
                                      input int size, input logic [1:0] burst);
    return tb_util::io_push_read(id, addr, len, size, burst);
  endfunction

  function automatic int io_push_write(input int id, input logic [47:0] addr, input int len,
                                       input int size, input logic [1:0] burst,
                                       input int strobe_mode);
    return tb_util::io_push_write(id, addr, len, size, burst, strobe_mode);
  endfunction

  // test registry
  // Every test runs in an initial block of its own, so that Verilator builds one coroutine per
  // test. A single block calling every test became one C++ function too large to compile.
  bit test_go = 1'b0;
  bit test_found = 1'b0;
  bit test_done = 1'b0;

`define TB_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == `"NAME`") begin \
      test_found = 1'b1; \
      CALL; \
      test_done = 1'b1; \
    end \
  end

  // test helpers and test groups
  `include "tb_tests.svh"
  `include "coherence_tests.svh"
  `include "random_tests.svh"
  `include "perf_tests.svh"
  `include "reset_tests.svh"
  `include "error_tests.svh"
  `include "io_tests.svh"
  `include "csr_tests.svh"
  `include "protocol_tests.svh"
  `include "pref_tests.svh"
  `include "datapath_tests.svh"
  `include "amo_tests.svh"
  `include "wb_tests.svh"
  `include "progress_tests.svh"
  `include "cover_tests.svh"
  `include "errlost_tests.svh"
  `include "wrorder_tests.svh"
  `include "liveness_tests.svh"
  `include "held_tests.svh"

  initial begin
    int value;
    longint long_value;
    if ($value$plusargs("seed=%d", value)) seed = value;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if ($value$plusargs("max_cycles=%d", long_value)) max_cycles = long_value;
    if ($test$plusargs("no_backdoor")) backdoor_on = 1'b0;
    amo_enabled = AMO_EN;
    default_knobs();
    yl2_ref_init(seed, AMO_EN);
    backdoor_setup();

    // a falling edge before the first clock resets every asynchronous flop
    #0.2 rst_n = 1'b0;
    run_cycles(10);
    @(negedge clk);
    rst_n = 1'b1;

    $display("TEST %s seed %0d start SETS=%0d PREF_EN=%0d PART_EN=%0d AMO_EN=%0d IOP_EN=%0d",
             test_name, seed, SETS, PREF_EN, PART_EN, AMO_EN, IOP_EN);
    test_go = 1'b1;
    @(posedge clk);
    if (!test_found) begin
      $display("ERROR unknown test %s", test_name);
      finish(1'b0, "unknown test");
    end
    wait (test_done);
    end_of_test();
  end

endmodule
