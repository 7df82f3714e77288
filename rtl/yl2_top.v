module yl2_top #(
    parameter SETS    = 512,
    parameter PREF_EN = 1,
    parameter PART_EN = 1,
    parameter AMO_EN  = 1,
    parameter IOP_EN  = 1
) (
    clk,
    rst_n,
    irq,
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
    m_axi_rready,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr
);

  `include "yl2_defs.vh"

  localparam AXI_LEN_W = 8;
  localparam AXI_SIZE_W = 3;
  localparam AXI_BURST_W = 2;
  localparam AXI_CACHE_W = 4;
  localparam AXI_PROT_W = 3;
  localparam AXI_RESP_W = 2;
  localparam IO_ID_W = 4;
  localparam APB_ADDR_W = 12;
  localparam APB_DATA_W = 32;
  localparam APB_STRB_W = 4;
  localparam APB_PROT_W = 3;
  localparam CFG_CLASS_W = 2 * YL2_SRCS;
  localparam CFG_MASK_W = 4 * YL2_WAYS;
  localparam ERR_KIND_W = 4;
  localparam ERR_SYNDROME_W = 8;
  localparam EVENT_W = YL2_EVT_N * YL2_EVT_INC_W;
  localparam SET_W = $clog2(SETS);

  input clk;
  input rst_n;
  output irq;

  // core ports
  input [YL2_CORES-1:0] core_req_valid;
  output [YL2_CORES-1:0] core_req_ready;
  input [YL2_CORES*YL2_OPC_W-1:0] core_req_opcode;
  input [YL2_CORES*YL2_ADDR_W-1:0] core_req_addr;
  input [YL2_CORES*YL2_AMO_W-1:0] core_req_amo_op;
  input [YL2_CORES-1:0] core_req_amo_size;
  input [YL2_CORES-1:0] core_req_two_beats;
  input [YL2_CORES*YL2_DATA_W-1:0] core_req_data;
  input [YL2_CORES*YL2_STRB_W-1:0] core_req_mask;
  input [YL2_CORES-1:0] core_req_poison;
  input [YL2_CORES-1:0] core_req_last;
  output [YL2_CORES-1:0] core_snp_valid;
  input [YL2_CORES-1:0] core_snp_ready;
  output [YL2_CORES-1:0] core_snp_opcode;
  output [YL2_CORES*YL2_LINE_W-1:0] core_snp_line;
  input [YL2_CORES-1:0] core_srsp_valid;
  output [YL2_CORES-1:0] core_srsp_ready;
  input [YL2_CORES*YL2_LINE_W-1:0] core_srsp_line;
  input [YL2_CORES-1:0] core_srsp_state;
  input [YL2_CORES-1:0] core_srsp_has_data;
  input [YL2_CORES*YL2_DATA_W-1:0] core_srsp_data;
  input [YL2_CORES-1:0] core_srsp_poison;
  input [YL2_CORES-1:0] core_srsp_last;
  output [YL2_CORES-1:0] core_gnt_valid;
  input [YL2_CORES-1:0] core_gnt_ready;
  output [YL2_CORES*YL2_LINE_W-1:0] core_gnt_line;
  output [YL2_CORES*YL2_OPC_W-1:0] core_gnt_opcode;
  output [YL2_CORES*YL2_STATE_W-1:0] core_gnt_state;
  output [YL2_CORES-1:0] core_gnt_has_data;
  output [YL2_CORES-1:0] core_gnt_error;
  output [YL2_CORES*YL2_DATA_W-1:0] core_gnt_data;
  output [YL2_CORES-1:0] core_gnt_poison;
  output [YL2_CORES-1:0] core_gnt_last;
  input [YL2_CORES-1:0] core_ack_valid;
  output [YL2_CORES-1:0] core_ack_ready;
  input [YL2_CORES*YL2_LINE_W-1:0] core_ack_line;

  // memory masters
  output [YL2_BANKS*YL2_MEM_ID_W-1:0] m_axi_awid;
  output [YL2_BANKS*YL2_ADDR_W-1:0] m_axi_awaddr;
  output [YL2_BANKS*AXI_LEN_W-1:0] m_axi_awlen;
  output [YL2_BANKS*AXI_SIZE_W-1:0] m_axi_awsize;
  output [YL2_BANKS*AXI_BURST_W-1:0] m_axi_awburst;
  output [YL2_BANKS*AXI_CACHE_W-1:0] m_axi_awcache;
  output [YL2_BANKS*AXI_PROT_W-1:0] m_axi_awprot;
  output [YL2_BANKS-1:0] m_axi_awvalid;
  input [YL2_BANKS-1:0] m_axi_awready;
  output [YL2_BANKS*YL2_DATA_W-1:0] m_axi_wdata;
  output [YL2_BANKS*YL2_STRB_W-1:0] m_axi_wstrb;
  output [YL2_BANKS-1:0] m_axi_wlast;
  output [YL2_BANKS-1:0] m_axi_wuser;
  output [YL2_BANKS-1:0] m_axi_wvalid;
  input [YL2_BANKS-1:0] m_axi_wready;
  input [YL2_BANKS*YL2_MEM_ID_W-1:0] m_axi_bid;
  input [YL2_BANKS*AXI_RESP_W-1:0] m_axi_bresp;
  input [YL2_BANKS-1:0] m_axi_bvalid;
  output [YL2_BANKS-1:0] m_axi_bready;
  output [YL2_BANKS*YL2_MEM_ID_W-1:0] m_axi_arid;
  output [YL2_BANKS*YL2_ADDR_W-1:0] m_axi_araddr;
  output [YL2_BANKS*AXI_LEN_W-1:0] m_axi_arlen;
  output [YL2_BANKS*AXI_SIZE_W-1:0] m_axi_arsize;
  output [YL2_BANKS*AXI_BURST_W-1:0] m_axi_arburst;
  output [YL2_BANKS*AXI_CACHE_W-1:0] m_axi_arcache;
  output [YL2_BANKS*AXI_PROT_W-1:0] m_axi_arprot;
  output [YL2_BANKS-1:0] m_axi_arvalid;
  input [YL2_BANKS-1:0] m_axi_arready;
  input [YL2_BANKS*YL2_MEM_ID_W-1:0] m_axi_rid;
  input [YL2_BANKS*YL2_DATA_W-1:0] m_axi_rdata;
  input [YL2_BANKS*AXI_RESP_W-1:0] m_axi_rresp;
  input [YL2_BANKS-1:0] m_axi_rlast;
  input [YL2_BANKS-1:0] m_axi_ruser;
  input [YL2_BANKS-1:0] m_axi_rvalid;
  output [YL2_BANKS-1:0] m_axi_rready;

  // I/O slave
  input [IO_ID_W-1:0] s_axi_awid;
  input [YL2_ADDR_W-1:0] s_axi_awaddr;
  input [AXI_LEN_W-1:0] s_axi_awlen;
  input [AXI_SIZE_W-1:0] s_axi_awsize;
  input [AXI_BURST_W-1:0] s_axi_awburst;
  input s_axi_awvalid;
  output s_axi_awready;
  input [YL2_DATA_W-1:0] s_axi_wdata;
  input [YL2_STRB_W-1:0] s_axi_wstrb;
  input s_axi_wlast;
  input s_axi_wvalid;
  output s_axi_wready;
  output [IO_ID_W-1:0] s_axi_bid;
  output [AXI_RESP_W-1:0] s_axi_bresp;
  output s_axi_bvalid;
  input s_axi_bready;
  input [IO_ID_W-1:0] s_axi_arid;
  input [YL2_ADDR_W-1:0] s_axi_araddr;
  input [AXI_LEN_W-1:0] s_axi_arlen;
  input [AXI_SIZE_W-1:0] s_axi_arsize;
  input [AXI_BURST_W-1:0] s_axi_arburst;
  input s_axi_arvalid;
  output s_axi_arready;
  output [IO_ID_W-1:0] s_axi_rid;
  output [YL2_DATA_W-1:0] s_axi_rdata;
  output [AXI_RESP_W-1:0] s_axi_rresp;
  output s_axi_rlast;
  output s_axi_rvalid;
  input s_axi_rready;

  // register port
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [APB_ADDR_W-1:0] apb_paddr;
  input [APB_DATA_W-1:0] apb_pwdata;
  input [APB_STRB_W-1:0] apb_pstrb;
  input [APB_PROT_W-1:0] apb_pprot;
  output [APB_DATA_W-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;

  wire rst_sync_n;
  reg init_done_q;

  // crossbar sources and destinations
  wire [YL2_CORES-1:0] cp_req_valid;
  wire [YL2_CORES-1:0] xb_src_req_ready;
  wire [YL2_CORES*YL2_BANK_W-1:0] cp_req_bank;
  wire [YL2_CORES*YL2_REQ_HDR_W-1:0] cp_req_hdr;
  wire [YL2_CORES*YL2_DATA_W-1:0] cp_req_data;
  wire [YL2_CORES*YL2_STRB_W-1:0] cp_req_mask;
  wire [YL2_CORES-1:0] cp_req_poison;
  wire [YL2_CORES-1:0] cp_req_last;
  wire [YL2_CORES*YL2_BANKS-1:0] xb_src_req_credit;
  wire [YL2_CORES-1:0] cp_evict_valid;
  wire [YL2_CORES-1:0] xb_src_evict_ready;
  wire [YL2_CORES*YL2_BANK_W-1:0] cp_evict_bank;
  wire [YL2_CORES*YL2_REQ_HDR_W-1:0] cp_evict_hdr;
  wire [YL2_CORES*YL2_DATA_W-1:0] cp_evict_data;
  wire [YL2_CORES-1:0] cp_evict_poison;
  wire [YL2_CORES-1:0] cp_evict_last;
  wire [YL2_CORES*YL2_BANKS-1:0] xb_src_evict_credit;
  wire [YL2_CORES-1:0] cp_srsp_valid;
  wire [YL2_CORES-1:0] xb_src_srsp_ready;
  wire [YL2_CORES*YL2_BANK_W-1:0] cp_srsp_bank;
  wire [YL2_CORES*YL2_RSP_HDR_W-1:0] cp_srsp_hdr;
  wire [YL2_CORES*YL2_DATA_W-1:0] cp_srsp_data;
  wire [YL2_CORES-1:0] cp_srsp_poison;
  wire [YL2_CORES-1:0] cp_srsp_last;
  wire [YL2_CORES*YL2_BANKS-1:0] cp_snp_credit;
  wire [YL2_CORES*YL2_BANKS-1:0] cp_gntd_credit;
  wire [YL2_CORES*YL2_BANKS-1:0] cp_gntn_credit;
  wire [YL2_CORES*YL2_BANKS-1:0] xb_dst_snp_valid;
  wire [YL2_CORES*YL2_BANKS-1:0] xb_dst_gntd_valid;
  wire [YL2_CORES*YL2_BANKS-1:0] xb_dst_gntn_valid;

  // source and destination 8, the I/O port
  wire io_req_valid;
  wire io_req_ready;
  wire [YL2_BANK_W-1:0] io_req_bank;
  wire [YL2_REQ_HDR_W-1:0] io_req_hdr;
  wire [YL2_DATA_W-1:0] io_req_data;
  wire [YL2_STRB_W-1:0] io_req_mask;
  wire io_req_poison;
  wire io_req_last;
  wire [YL2_BANKS-1:0] io_req_credit;
  wire [YL2_BANKS-1:0] io_gntd_valid;
  wire [YL2_BANKS-1:0] io_gntn_valid;
  wire [YL2_BANKS-1:0] io_gntd_credit;
  wire [YL2_BANKS-1:0] io_gntn_credit;

  // shared response payloads, one per bank
  wire [YL2_BANKS*YL2_SNP_HDR_W-1:0] xb_dst_snp_hdr;
  wire [YL2_BANKS*YL2_GNT_HDR_W-1:0] xb_dst_gntd_hdr;
  wire [YL2_BANKS*YL2_DATA_W-1:0] xb_dst_gntd_data;
  wire [YL2_BANKS-1:0] xb_dst_gntd_poison;
  wire [YL2_BANKS-1:0] xb_dst_gntd_last;
  wire [YL2_BANKS*YL2_GNT_HDR_W-1:0] xb_dst_gntn_hdr;

  // bank inputs
  wire [YL2_BANKS-1:0] xb_req_valid;
  wire [YL2_BANKS*YL2_REQ_HDR_W-1:0] xb_req_hdr;
  wire [YL2_BANKS*YL2_DATA_W-1:0] xb_req_data;
  wire [YL2_BANKS*YL2_STRB_W-1:0] xb_req_mask;
  wire [YL2_BANKS-1:0] xb_req_poison;
  wire [YL2_BANKS-1:0] xb_req_last;
  wire [YL2_BANKS-1:0] xb_evict_valid;
  wire [YL2_BANKS*YL2_REQ_HDR_W-1:0] xb_evict_hdr;
  wire [YL2_BANKS*YL2_DATA_W-1:0] xb_evict_data;
  wire [YL2_BANKS-1:0] xb_evict_poison;
  wire [YL2_BANKS-1:0] xb_evict_last;
  wire [YL2_BANKS-1:0] xb_srsp_valid;
  wire [YL2_BANKS*YL2_RSP_HDR_W-1:0] xb_srsp_hdr;
  wire [YL2_BANKS*YL2_DATA_W-1:0] xb_srsp_data;
  wire [YL2_BANKS-1:0] xb_srsp_poison;
  wire [YL2_BANKS-1:0] xb_srsp_last;
  wire [YL2_BANKS*YL2_CORES-1:0] xb_snp_credit;
  wire [YL2_BANKS*YL2_SRCS-1:0] xb_gntd_credit;
  wire [YL2_BANKS*YL2_SRCS-1:0] xb_gntn_credit;

  // bank outputs
  wire [YL2_BANKS*YL2_SRCS-1:0] bk_req_credit;
  wire [YL2_BANKS*YL2_CORES-1:0] bk_evict_credit;
  wire [YL2_BANKS-1:0] bk_snp_valid;
  wire [YL2_BANKS*YL2_CORES-1:0] bk_snp_targets;
  wire [YL2_BANKS*YL2_SNP_HDR_W-1:0] bk_snp_hdr;
  wire [YL2_BANKS-1:0] bk_gntd_valid;
  wire [YL2_BANKS*YL2_GNT_HDR_W-1:0] bk_gntd_hdr;
  wire [YL2_BANKS*YL2_DATA_W-1:0] bk_gntd_data;
  wire [YL2_BANKS-1:0] bk_gntd_poison;
  wire [YL2_BANKS-1:0] bk_gntd_last;
  wire [YL2_BANKS-1:0] bk_gntn_valid;
  wire [YL2_BANKS*YL2_GNT_HDR_W-1:0] bk_gntn_hdr;
  wire [YL2_BANKS-1:0] bk_init_done;
  wire [YL2_BANKS*YL2_MSHR_W-1:0] bk_mshr_busy;
  wire [YL2_BANKS-1:0] bk_err_valid;
  wire [YL2_BANKS-1:0] bk_err_lost;
  wire [YL2_BANKS*YL2_ADDR_W-1:0] bk_err_lost_addr;
  wire [YL2_BANKS*ERR_KIND_W-1:0] bk_err_kind;
  wire [YL2_BANKS*YL2_ADDR_W-1:0] bk_err_addr;
  wire [YL2_BANKS*YL2_WAY_W-1:0] bk_err_way;
  wire [YL2_BANKS*ERR_SYNDROME_W-1:0] bk_err_syndrome;
  wire [YL2_BANKS-1:0] bk_err_beat;
  wire [YL2_BANKS-1:0] bk_mnt_ready;
  wire [YL2_BANKS-1:0] bk_mnt_done;
  wire [YL2_BANKS-1:0] bk_flush_done;
  wire [YL2_BANKS*EVENT_W-1:0] bk_event;

  // register unit outputs
  wire [CFG_CLASS_W-1:0] cfg_class_of_src;
  wire [CFG_MASK_W-1:0] cfg_way_mask;
  wire [YL2_BANKS-1:0] cs_mnt_valid;
  wire [YL2_MOP_W-1:0] cs_mnt_op;
  wire cs_mnt_by_way;
  wire [YL2_ADDR_W-1:0] cs_mnt_addr;
  wire [SET_W-1:0] cs_mnt_set;
  wire [YL2_WAY_W-1:0] cs_mnt_way;
  wire [YL2_BANKS-1:0] cs_flush_start;
  wire [YL2_BANKS-1:0] cs_scrub_tick;

  // prefetch control, left unread when PREF_EN = 0 removes the prefetchers
  /* verilator lint_off UNUSEDSIGNAL */
  wire cfg_pref_en;
  wire [YL2_PF_DEGREE_W-1:0] cfg_pref_degree;
  wire [YL2_PF_THRESHOLD_W-1:0] cfg_pref_threshold;
  /* verilator lint_on UNUSEDSIGNAL */

  // prefetch throttle drops
  wire [YL2_CORES-1:0] pf_drop_valid;
  wire [YL2_CORES*YL2_BANK_W-1:0] pf_drop_bank;

  // reset and initialization
  yl2_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &bk_init_done;
    end
  end

  // core ports
  genvar c;
  genvar b;
  generate
    for (c = 0; c < YL2_CORES; c = c + 1) begin : gen_cport
      /* verilator lint_off UNUSEDSIGNAL */
      wire cp_train_valid;
      wire [YL2_ADDR_W-1:0] cp_train_addr;
      wire cp_pf_ready;
      /* verilator lint_on UNUSEDSIGNAL */
      wire pf_req_valid;
      wire [YL2_ADDR_W-1:0] pf_req_addr;

      // The request channel enters through two-entry buffers, so core_req_ready
      // is a flop output. Without them the crossbar arbitration made each core's
      // ready a combinational function of every other core's request inputs.
      // Evictions have their own buffer, so an accepted eviction never waits behind a
      // request that waits for a credit of its bank.
      localparam REQ_BUF_W = YL2_OPC_W + YL2_ADDR_W + YL2_AMO_W + YL2_DATA_W + YL2_STRB_W + 4;
      localparam EVICT_BUF_W = YL2_OPC_W + YL2_ADDR_W + YL2_AMO_W + YL2_DATA_W + 4;
      wire [YL2_OPC_W-1:0] core_opcode = core_req_opcode[c*YL2_OPC_W+:YL2_OPC_W];
      wire core_is_evict = (core_opcode == YL2_OPC_EVICT_CLEAN) ||
          (core_opcode == YL2_OPC_EVICT_DIRTY);
      wire req_buf_push = core_req_valid[c] && core_req_ready[c] && !core_is_evict;
      wire req_buf_ready;
      wire req_buf_valid;
      wire req_buf_pop;
      wire [REQ_BUF_W-1:0] req_buf_in;
      wire [REQ_BUF_W-1:0] req_buf_out;
      wire [1:0] unused_req_buf_count;
      wire evict_buf_push = core_req_valid[c] && core_req_ready[c] && core_is_evict;
      wire evict_buf_ready;
      wire evict_buf_valid;
      wire evict_buf_pop;
      wire [EVICT_BUF_W-1:0] evict_buf_in;
      wire [EVICT_BUF_W-1:0] evict_buf_out;
      wire [1:0] unused_evict_buf_count;

      // ready needs room in both, because it may not depend on the opcode
      assign core_req_ready[c] = init_done_q && req_buf_ready && evict_buf_ready;
      assign req_buf_in = {
        core_req_opcode[c*YL2_OPC_W+:YL2_OPC_W],
        core_req_addr[c*YL2_ADDR_W+:YL2_ADDR_W],
        core_req_amo_op[c*YL2_AMO_W+:YL2_AMO_W],
        core_req_amo_size[c],
        core_req_two_beats[c],
        core_req_data[c*YL2_DATA_W+:YL2_DATA_W],
        core_req_mask[c*YL2_STRB_W+:YL2_STRB_W],
        core_req_poison[c],
        core_req_last[c]
      };

      yl2_fifo #(
          .WIDTH(REQ_BUF_W),
          .DEPTH(2)
      ) u_req_buf (
          .clk      (clk),
          .rst_n    (rst_sync_n),
          .in_valid (req_buf_push),
          .in_ready (req_buf_ready),
          .in_data  (req_buf_in),
          .out_valid(req_buf_valid),
          .out_ready(req_buf_pop),
          .out_data (req_buf_out),
          .count    (unused_req_buf_count)
      );

      assign evict_buf_in = {
        core_opcode,
        core_req_addr[c*YL2_ADDR_W+:YL2_ADDR_W],
        core_req_amo_op[c*YL2_AMO_W+:YL2_AMO_W],
        core_req_amo_size[c],
        core_req_two_beats[c],
        core_req_data[c*YL2_DATA_W+:YL2_DATA_W],
        core_req_poison[c],
        core_req_last[c]
      };

      yl2_fifo #(
          .WIDTH(EVICT_BUF_W),
          .DEPTH(2)
      ) u_evict_buf (
          .clk      (clk),
          .rst_n    (rst_sync_n),
          .in_valid (evict_buf_push),
          .in_ready (evict_buf_ready),
          .in_data  (evict_buf_in),
          .out_valid(evict_buf_valid),
          .out_ready(evict_buf_pop),
          .out_data (evict_buf_out),
          .count    (unused_evict_buf_count)
      );

      yl2_cport #(
          .SRC(c)
      ) u_cport (
          .clk                 (clk),
          .rst_n               (rst_sync_n),
          .init_done           (init_done_q),
          .core_req_valid      (req_buf_valid),
          .core_req_ready      (req_buf_pop),
          .core_req_opcode     (req_buf_out[REQ_BUF_W-1-:YL2_OPC_W]),
          .core_req_addr       (req_buf_out[REQ_BUF_W-1-YL2_OPC_W-:YL2_ADDR_W]),
          .core_req_amo_op     (req_buf_out[YL2_DATA_W+YL2_STRB_W+4+:YL2_AMO_W]),
          .core_req_amo_size   (req_buf_out[YL2_DATA_W+YL2_STRB_W+3]),
          .core_req_two_beats  (req_buf_out[YL2_DATA_W+YL2_STRB_W+2]),
          .core_req_data       (req_buf_out[YL2_STRB_W+2+:YL2_DATA_W]),
          .core_req_mask       (req_buf_out[2+:YL2_STRB_W]),
          .core_req_poison     (req_buf_out[1]),
          .core_req_last       (req_buf_out[0]),
          .core_evict_valid    (evict_buf_valid),
          .core_evict_ready    (evict_buf_pop),
          .core_evict_opcode   (evict_buf_out[EVICT_BUF_W-1-:YL2_OPC_W]),
          .core_evict_addr     (evict_buf_out[EVICT_BUF_W-1-YL2_OPC_W-:YL2_ADDR_W]),
          .core_evict_amo_op   (evict_buf_out[YL2_DATA_W+4+:YL2_AMO_W]),
          .core_evict_amo_size (evict_buf_out[YL2_DATA_W+3]),
          .core_evict_two_beats(evict_buf_out[YL2_DATA_W+2]),
          .core_evict_data     (evict_buf_out[2+:YL2_DATA_W]),
          .core_evict_poison   (evict_buf_out[1]),
          .core_evict_last     (evict_buf_out[0]),
          .core_snp_valid      (core_snp_valid[c]),
          .core_snp_ready      (core_snp_ready[c]),
          .core_snp_opcode     (core_snp_opcode[c]),
          .core_snp_line       (core_snp_line[c*YL2_LINE_W+:YL2_LINE_W]),
          .core_srsp_valid     (core_srsp_valid[c]),
          .core_srsp_ready     (core_srsp_ready[c]),
          .core_srsp_line      (core_srsp_line[c*YL2_LINE_W+:YL2_LINE_W]),
          .core_srsp_state     (core_srsp_state[c]),
          .core_srsp_has_data  (core_srsp_has_data[c]),
          .core_srsp_data      (core_srsp_data[c*YL2_DATA_W+:YL2_DATA_W]),
          .core_srsp_poison    (core_srsp_poison[c]),
          .core_srsp_last      (core_srsp_last[c]),
          .core_gnt_valid      (core_gnt_valid[c]),
          .core_gnt_ready      (core_gnt_ready[c]),
          .core_gnt_line       (core_gnt_line[c*YL2_LINE_W+:YL2_LINE_W]),
          .core_gnt_opcode     (core_gnt_opcode[c*YL2_OPC_W+:YL2_OPC_W]),
          .core_gnt_state      (core_gnt_state[c*YL2_STATE_W+:YL2_STATE_W]),
          .core_gnt_has_data   (core_gnt_has_data[c]),
          .core_gnt_error      (core_gnt_error[c]),
          .core_gnt_data       (core_gnt_data[c*YL2_DATA_W+:YL2_DATA_W]),
          .core_gnt_poison     (core_gnt_poison[c]),
          .core_gnt_last       (core_gnt_last[c]),
          .core_ack_valid      (core_ack_valid[c]),
          .core_ack_ready      (core_ack_ready[c]),
          .core_ack_line       (core_ack_line[c*YL2_LINE_W+:YL2_LINE_W]),
          .cp_req_valid        (cp_req_valid[c]),
          .xb_req_ready        (xb_src_req_ready[c]),
          .cp_req_bank         (cp_req_bank[c*YL2_BANK_W+:YL2_BANK_W]),
          .cp_req_hdr          (cp_req_hdr[c*YL2_REQ_HDR_W+:YL2_REQ_HDR_W]),
          .cp_req_data         (cp_req_data[c*YL2_DATA_W+:YL2_DATA_W]),
          .cp_req_mask         (cp_req_mask[c*YL2_STRB_W+:YL2_STRB_W]),
          .cp_req_poison       (cp_req_poison[c]),
          .cp_req_last         (cp_req_last[c]),
          .cp_evict_valid      (cp_evict_valid[c]),
          .xb_evict_ready      (xb_src_evict_ready[c]),
          .cp_evict_bank       (cp_evict_bank[c*YL2_BANK_W+:YL2_BANK_W]),
          .cp_evict_hdr        (cp_evict_hdr[c*YL2_REQ_HDR_W+:YL2_REQ_HDR_W]),
          .cp_evict_data       (cp_evict_data[c*YL2_DATA_W+:YL2_DATA_W]),
          .cp_evict_poison     (cp_evict_poison[c]),
          .cp_evict_last       (cp_evict_last[c]),
          .cp_srsp_valid       (cp_srsp_valid[c]),
          .xb_srsp_ready       (xb_src_srsp_ready[c]),
          .cp_srsp_bank        (cp_srsp_bank[c*YL2_BANK_W+:YL2_BANK_W]),
          .cp_srsp_hdr         (cp_srsp_hdr[c*YL2_RSP_HDR_W+:YL2_RSP_HDR_W]),
          .cp_srsp_data        (cp_srsp_data[c*YL2_DATA_W+:YL2_DATA_W]),
          .cp_srsp_poison      (cp_srsp_poison[c]),
          .cp_srsp_last        (cp_srsp_last[c]),
          .xb_req_credit       (xb_src_req_credit[c*YL2_BANKS+:YL2_BANKS]),
          .xb_evict_credit     (xb_src_evict_credit[c*YL2_BANKS+:YL2_BANKS]),
          .xb_snp_valid        (xb_dst_snp_valid[c*YL2_BANKS+:YL2_BANKS]),
          .xb_snp_hdr          (xb_dst_snp_hdr),
          .xb_gntd_valid       (xb_dst_gntd_valid[c*YL2_BANKS+:YL2_BANKS]),
          .xb_gntd_hdr         (xb_dst_gntd_hdr),
          .xb_gntd_data        (xb_dst_gntd_data),
          .xb_gntd_poison      (xb_dst_gntd_poison),
          .xb_gntd_last        (xb_dst_gntd_last),
          .xb_gntn_valid       (xb_dst_gntn_valid[c*YL2_BANKS+:YL2_BANKS]),
          .xb_gntn_hdr         (xb_dst_gntn_hdr),
          .cp_snp_credit       (cp_snp_credit[c*YL2_BANKS+:YL2_BANKS]),
          .cp_gntd_credit      (cp_gntd_credit[c*YL2_BANKS+:YL2_BANKS]),
          .cp_gntn_credit      (cp_gntn_credit[c*YL2_BANKS+:YL2_BANKS]),
          .cp_train_valid      (cp_train_valid),
          .cp_train_addr       (cp_train_addr),
          .pf_req_valid        (pf_req_valid),
          .pf_req_addr         (pf_req_addr),
          .cp_pf_ready         (cp_pf_ready)
      );

      // prefetcher, or idle prefetch inputs when left out
      if (PREF_EN != 0) begin : gen_pref
        yl2_pref u_pref (
            .clk               (clk),
            .rst_n             (rst_sync_n),
            .cp_train_valid    (cp_train_valid),
            .cp_train_addr     (cp_train_addr),
            .pf_req_valid      (pf_req_valid),
            .pf_req_addr       (pf_req_addr),
            .cp_pf_ready       (cp_pf_ready),
            .bk_mshr_busy      (bk_mshr_busy),
            .cfg_pref_en       (cfg_pref_en),
            .cfg_pref_degree   (cfg_pref_degree),
            .cfg_pref_threshold(cfg_pref_threshold),
            .pf_drop_valid     (pf_drop_valid[c]),
            .pf_drop_bank      (pf_drop_bank[c*YL2_BANK_W+:YL2_BANK_W])
        );
      end else begin : gen_no_pref
        assign pf_req_valid = 1'b0;
        assign pf_req_addr = {YL2_ADDR_W{1'b0}};
        assign pf_drop_valid[c] = 1'b0;
        assign pf_drop_bank[c*YL2_BANK_W+:YL2_BANK_W] = {YL2_BANK_W{1'b0}};
      end
    end
  endgenerate

  // crossbar
  yl2_xbar u_xbar (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .src_req_valid   ({io_req_valid, cp_req_valid}),
      .src_req_ready   ({io_req_ready, xb_src_req_ready}),
      .src_req_bank    ({io_req_bank, cp_req_bank}),
      .src_req_hdr     ({io_req_hdr, cp_req_hdr}),
      .src_req_data    ({io_req_data, cp_req_data}),
      .src_req_mask    ({io_req_mask, cp_req_mask}),
      .src_req_poison  ({io_req_poison, cp_req_poison}),
      .src_req_last    ({io_req_last, cp_req_last}),
      .src_req_credit  ({io_req_credit, xb_src_req_credit}),
      .src_evict_valid (cp_evict_valid),
      .src_evict_ready (xb_src_evict_ready),
      .src_evict_bank  (cp_evict_bank),
      .src_evict_hdr   (cp_evict_hdr),
      .src_evict_data  (cp_evict_data),
      .src_evict_poison(cp_evict_poison),
      .src_evict_last  (cp_evict_last),
      .src_evict_credit(xb_src_evict_credit),
      .src_srsp_valid  (cp_srsp_valid),
      .src_srsp_ready  (xb_src_srsp_ready),
      .src_srsp_bank   (cp_srsp_bank),
      .src_srsp_hdr    (cp_srsp_hdr),
      .src_srsp_data   (cp_srsp_data),
      .src_srsp_poison (cp_srsp_poison),
      .src_srsp_last   (cp_srsp_last),
      .dst_snp_credit  (cp_snp_credit),
      .dst_gntd_credit ({io_gntd_credit, cp_gntd_credit}),
      .dst_gntn_credit ({io_gntn_credit, cp_gntn_credit}),
      .dst_snp_valid   (xb_dst_snp_valid),
      .dst_snp_hdr     (xb_dst_snp_hdr),
      .dst_gntd_valid  ({io_gntd_valid, xb_dst_gntd_valid}),
      .dst_gntd_hdr    (xb_dst_gntd_hdr),
      .dst_gntd_data   (xb_dst_gntd_data),
      .dst_gntd_poison (xb_dst_gntd_poison),
      .dst_gntd_last   (xb_dst_gntd_last),
      .dst_gntn_valid  ({io_gntn_valid, xb_dst_gntn_valid}),
      .dst_gntn_hdr    (xb_dst_gntn_hdr),
      .xb_req_valid    (xb_req_valid),
      .xb_req_hdr      (xb_req_hdr),
      .xb_req_data     (xb_req_data),
      .xb_req_mask     (xb_req_mask),
      .xb_req_poison   (xb_req_poison),
      .xb_req_last     (xb_req_last),
      .xb_evict_valid  (xb_evict_valid),
      .xb_evict_hdr    (xb_evict_hdr),
      .xb_evict_data   (xb_evict_data),
      .xb_evict_poison (xb_evict_poison),
      .xb_evict_last   (xb_evict_last),
      .xb_srsp_valid   (xb_srsp_valid),
      .xb_srsp_hdr     (xb_srsp_hdr),
      .xb_srsp_data    (xb_srsp_data),
      .xb_srsp_poison  (xb_srsp_poison),
      .xb_srsp_last    (xb_srsp_last),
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
      .bk_gntd_data    (bk_gntd_data),
      .bk_gntd_poison  (bk_gntd_poison),
      .bk_gntd_last    (bk_gntd_last),
      .bk_gntn_valid   (bk_gntn_valid),
      .bk_gntn_hdr     (bk_gntn_hdr)
  );

  // banks
  generate
    for (b = 0; b < YL2_BANKS; b = b + 1) begin : gen_bank
      yl2_bank #(
          .SETS   (SETS),
          .BANK   (b),
          .PART_EN(PART_EN),
          .AMO_EN (AMO_EN)
      ) u_bank (
          .clk             (clk),
          .rst_n           (rst_sync_n),
          .xb_req_valid    (xb_req_valid[b]),
          .xb_req_hdr      (xb_req_hdr[b*YL2_REQ_HDR_W+:YL2_REQ_HDR_W]),
          .xb_req_data     (xb_req_data[b*YL2_DATA_W+:YL2_DATA_W]),
          .xb_req_mask     (xb_req_mask[b*YL2_STRB_W+:YL2_STRB_W]),
          .xb_req_poison   (xb_req_poison[b]),
          .xb_req_last     (xb_req_last[b]),
          .xb_evict_valid  (xb_evict_valid[b]),
          .xb_evict_hdr    (xb_evict_hdr[b*YL2_REQ_HDR_W+:YL2_REQ_HDR_W]),
          .xb_evict_data   (xb_evict_data[b*YL2_DATA_W+:YL2_DATA_W]),
          .xb_evict_poison (xb_evict_poison[b]),
          .xb_evict_last   (xb_evict_last[b]),
          .xb_srsp_valid   (xb_srsp_valid[b]),
          .xb_srsp_hdr     (xb_srsp_hdr[b*YL2_RSP_HDR_W+:YL2_RSP_HDR_W]),
          .xb_srsp_data    (xb_srsp_data[b*YL2_DATA_W+:YL2_DATA_W]),
          .xb_srsp_poison  (xb_srsp_poison[b]),
          .xb_srsp_last    (xb_srsp_last[b]),
          .xb_snp_credit   (xb_snp_credit[b*YL2_CORES+:YL2_CORES]),
          .xb_gntd_credit  (xb_gntd_credit[b*YL2_SRCS+:YL2_SRCS]),
          .xb_gntn_credit  (xb_gntn_credit[b*YL2_SRCS+:YL2_SRCS]),
          .bk_req_credit   (bk_req_credit[b*YL2_SRCS+:YL2_SRCS]),
          .bk_evict_credit (bk_evict_credit[b*YL2_CORES+:YL2_CORES]),
          .bk_snp_valid    (bk_snp_valid[b]),
          .bk_snp_targets  (bk_snp_targets[b*YL2_CORES+:YL2_CORES]),
          .bk_snp_hdr      (bk_snp_hdr[b*YL2_SNP_HDR_W+:YL2_SNP_HDR_W]),
          .bk_gntd_valid   (bk_gntd_valid[b]),
          .bk_gntd_hdr     (bk_gntd_hdr[b*YL2_GNT_HDR_W+:YL2_GNT_HDR_W]),
          .bk_gntd_data    (bk_gntd_data[b*YL2_DATA_W+:YL2_DATA_W]),
          .bk_gntd_poison  (bk_gntd_poison[b]),
          .bk_gntd_last    (bk_gntd_last[b]),
          .bk_gntn_valid   (bk_gntn_valid[b]),
          .bk_gntn_hdr     (bk_gntn_hdr[b*YL2_GNT_HDR_W+:YL2_GNT_HDR_W]),
          .bk_init_done    (bk_init_done[b]),
          .bk_mshr_busy    (bk_mshr_busy[b*YL2_MSHR_W+:YL2_MSHR_W]),
          .cfg_class_of_src(cfg_class_of_src),
          .cfg_way_mask    (cfg_way_mask),
          .bk_err_valid    (bk_err_valid[b]),
          .bk_err_lost     (bk_err_lost[b]),
          .bk_err_lost_addr(bk_err_lost_addr[b*YL2_ADDR_W+:YL2_ADDR_W]),
          .bk_err_kind     (bk_err_kind[b*ERR_KIND_W+:ERR_KIND_W]),
          .bk_err_addr     (bk_err_addr[b*YL2_ADDR_W+:YL2_ADDR_W]),
          .bk_err_way      (bk_err_way[b*YL2_WAY_W+:YL2_WAY_W]),
          .bk_err_syndrome (bk_err_syndrome[b*ERR_SYNDROME_W+:ERR_SYNDROME_W]),
          .bk_err_beat     (bk_err_beat[b]),
          .cs_mnt_valid    (cs_mnt_valid[b]),
          .bk_mnt_ready    (bk_mnt_ready[b]),
          .cs_mnt_op       (cs_mnt_op),
          .cs_mnt_by_way   (cs_mnt_by_way),
          .cs_mnt_addr     (cs_mnt_addr),
          .cs_mnt_set      (cs_mnt_set),
          .cs_mnt_way      (cs_mnt_way),
          .bk_mnt_done     (bk_mnt_done[b]),
          .cs_flush_start  (cs_flush_start[b]),
          .bk_flush_done   (bk_flush_done[b]),
          .cs_scrub_tick   (cs_scrub_tick[b]),
          .bk_event        (bk_event[b*EVENT_W+:EVENT_W]),
          .m_axi_awid      (m_axi_awid[b*YL2_MEM_ID_W+:YL2_MEM_ID_W]),
          .m_axi_awaddr    (m_axi_awaddr[b*YL2_ADDR_W+:YL2_ADDR_W]),
          .m_axi_awlen     (m_axi_awlen[b*AXI_LEN_W+:AXI_LEN_W]),
          .m_axi_awsize    (m_axi_awsize[b*AXI_SIZE_W+:AXI_SIZE_W]),
          .m_axi_awburst   (m_axi_awburst[b*AXI_BURST_W+:AXI_BURST_W]),
          .m_axi_awcache   (m_axi_awcache[b*AXI_CACHE_W+:AXI_CACHE_W]),
          .m_axi_awprot    (m_axi_awprot[b*AXI_PROT_W+:AXI_PROT_W]),
          .m_axi_awvalid   (m_axi_awvalid[b]),
          .m_axi_awready   (m_axi_awready[b]),
          .m_axi_wdata     (m_axi_wdata[b*YL2_DATA_W+:YL2_DATA_W]),
          .m_axi_wstrb     (m_axi_wstrb[b*YL2_STRB_W+:YL2_STRB_W]),
          .m_axi_wlast     (m_axi_wlast[b]),
          .m_axi_wuser     (m_axi_wuser[b]),
          .m_axi_wvalid    (m_axi_wvalid[b]),
          .m_axi_wready    (m_axi_wready[b]),
          .m_axi_bid       (m_axi_bid[b*YL2_MEM_ID_W+:YL2_MEM_ID_W]),
          .m_axi_bresp     (m_axi_bresp[b*AXI_RESP_W+:AXI_RESP_W]),
          .m_axi_bvalid    (m_axi_bvalid[b]),
          .m_axi_bready    (m_axi_bready[b]),
          .m_axi_arid      (m_axi_arid[b*YL2_MEM_ID_W+:YL2_MEM_ID_W]),
          .m_axi_araddr    (m_axi_araddr[b*YL2_ADDR_W+:YL2_ADDR_W]),
          .m_axi_arlen     (m_axi_arlen[b*AXI_LEN_W+:AXI_LEN_W]),
          .m_axi_arsize    (m_axi_arsize[b*AXI_SIZE_W+:AXI_SIZE_W]),
          .m_axi_arburst   (m_axi_arburst[b*AXI_BURST_W+:AXI_BURST_W]),
          .m_axi_arcache   (m_axi_arcache[b*AXI_CACHE_W+:AXI_CACHE_W]),
          .m_axi_arprot    (m_axi_arprot[b*AXI_PROT_W+:AXI_PROT_W]),
          .m_axi_arvalid   (m_axi_arvalid[b]),
          .m_axi_arready   (m_axi_arready[b]),
          .m_axi_rid       (m_axi_rid[b*YL2_MEM_ID_W+:YL2_MEM_ID_W]),
          .m_axi_rdata     (m_axi_rdata[b*YL2_DATA_W+:YL2_DATA_W]),
          .m_axi_rresp     (m_axi_rresp[b*AXI_RESP_W+:AXI_RESP_W]),
          .m_axi_rlast     (m_axi_rlast[b]),
          .m_axi_ruser     (m_axi_ruser[b]),
          .m_axi_rvalid    (m_axi_rvalid[b]),
          .m_axi_rready    (m_axi_rready[b])
      );
    end
  endgenerate

  // I/O port, or DECERR for every transaction when left out
  generate
    if (IOP_EN != 0) begin : gen_iop
      yl2_iop u_iop (
          .clk           (clk),
          .rst_n         (rst_sync_n),
          .init_done     (init_done_q),
          .s_axi_awid    (s_axi_awid),
          .s_axi_awaddr  (s_axi_awaddr),
          .s_axi_awlen   (s_axi_awlen),
          .s_axi_awsize  (s_axi_awsize),
          .s_axi_awburst (s_axi_awburst),
          .s_axi_awvalid (s_axi_awvalid),
          .s_axi_awready (s_axi_awready),
          .s_axi_wdata   (s_axi_wdata),
          .s_axi_wstrb   (s_axi_wstrb),
          .s_axi_wlast   (s_axi_wlast),
          .s_axi_wvalid  (s_axi_wvalid),
          .s_axi_wready  (s_axi_wready),
          .s_axi_bid     (s_axi_bid),
          .s_axi_bresp   (s_axi_bresp),
          .s_axi_bvalid  (s_axi_bvalid),
          .s_axi_bready  (s_axi_bready),
          .s_axi_arid    (s_axi_arid),
          .s_axi_araddr  (s_axi_araddr),
          .s_axi_arlen   (s_axi_arlen),
          .s_axi_arsize  (s_axi_arsize),
          .s_axi_arburst (s_axi_arburst),
          .s_axi_arvalid (s_axi_arvalid),
          .s_axi_arready (s_axi_arready),
          .s_axi_rid     (s_axi_rid),
          .s_axi_rdata   (s_axi_rdata),
          .s_axi_rresp   (s_axi_rresp),
          .s_axi_rlast   (s_axi_rlast),
          .s_axi_rvalid  (s_axi_rvalid),
          .s_axi_rready  (s_axi_rready),
          .io_req_valid  (io_req_valid),
          .xb_req_ready  (io_req_ready),
          .io_req_bank   (io_req_bank),
          .io_req_hdr    (io_req_hdr),
          .io_req_data   (io_req_data),
          .io_req_mask   (io_req_mask),
          .io_req_poison (io_req_poison),
          .io_req_last   (io_req_last),
          .xb_req_credit (io_req_credit),
          .xb_gntd_valid (io_gntd_valid),
          .xb_gntd_hdr   (xb_dst_gntd_hdr),
          .xb_gntd_data  (xb_dst_gntd_data),
          .xb_gntd_poison(xb_dst_gntd_poison),
          .xb_gntd_last  (xb_dst_gntd_last),
          .xb_gntn_valid (io_gntn_valid),
          .xb_gntn_hdr   (xb_dst_gntn_hdr),
          .io_gntd_credit(io_gntd_credit),
          .io_gntn_credit(io_gntn_credit)
      );
    end else begin : gen_iop_decerr
      assign io_req_valid   = 1'b0;
      assign io_req_bank    = {YL2_BANK_W{1'b0}};
      assign io_req_hdr     = {YL2_REQ_HDR_W{1'b0}};
      assign io_req_data    = {YL2_DATA_W{1'b0}};
      assign io_req_mask    = {YL2_STRB_W{1'b0}};
      assign io_req_poison  = 1'b0;
      assign io_req_last    = 1'b0;
      assign io_gntd_credit = {YL2_BANKS{1'b0}};
      assign io_gntn_credit = {YL2_BANKS{1'b0}};

      yl2_iop_decerr u_iop_decerr (
          .clk          (clk),
          .rst_n        (rst_sync_n),
          .init_done    (init_done_q),
          .s_axi_awid   (s_axi_awid),
          .s_axi_awvalid(s_axi_awvalid),
          .s_axi_awready(s_axi_awready),
          .s_axi_wlast  (s_axi_wlast),
          .s_axi_wvalid (s_axi_wvalid),
          .s_axi_wready (s_axi_wready),
          .s_axi_bid    (s_axi_bid),
          .s_axi_bresp  (s_axi_bresp),
          .s_axi_bvalid (s_axi_bvalid),
          .s_axi_bready (s_axi_bready),
          .s_axi_arid   (s_axi_arid),
          .s_axi_arlen  (s_axi_arlen),
          .s_axi_arvalid(s_axi_arvalid),
          .s_axi_arready(s_axi_arready),
          .s_axi_rid    (s_axi_rid),
          .s_axi_rdata  (s_axi_rdata),
          .s_axi_rresp  (s_axi_rresp),
          .s_axi_rlast  (s_axi_rlast),
          .s_axi_rvalid (s_axi_rvalid),
          .s_axi_rready (s_axi_rready)
      );
    end
  endgenerate

  // registers
  yl2_csr #(
      .SETS   (SETS),
      .PREF_EN(PREF_EN),
      .PART_EN(PART_EN),
      .AMO_EN (AMO_EN),
      .IOP_EN (IOP_EN)
  ) u_csr (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .init_done         (init_done_q),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .cfg_class_of_src  (cfg_class_of_src),
      .cfg_way_mask      (cfg_way_mask),
      .cfg_pref_en       (cfg_pref_en),
      .cfg_pref_degree   (cfg_pref_degree),
      .cfg_pref_threshold(cfg_pref_threshold),
      .cs_mnt_valid      (cs_mnt_valid),
      .bk_mnt_ready      (bk_mnt_ready),
      .cs_mnt_op         (cs_mnt_op),
      .cs_mnt_by_way     (cs_mnt_by_way),
      .cs_mnt_addr       (cs_mnt_addr),
      .cs_mnt_set        (cs_mnt_set),
      .cs_mnt_way        (cs_mnt_way),
      .bk_mnt_done       (bk_mnt_done),
      .cs_flush_start    (cs_flush_start),
      .bk_flush_done     (bk_flush_done),
      .cs_scrub_tick     (cs_scrub_tick),
      .bk_err_valid      (bk_err_valid),
      .bk_err_lost       (bk_err_lost),
      .bk_err_lost_addr  (bk_err_lost_addr),
      .bk_err_kind       (bk_err_kind),
      .bk_err_addr       (bk_err_addr),
      .bk_err_way        (bk_err_way),
      .bk_err_syndrome   (bk_err_syndrome),
      .bk_err_beat       (bk_err_beat),
      .bk_event          (bk_event),
      .pf_drop_valid     (pf_drop_valid),
      .pf_drop_bank      (pf_drop_bank)
  );

endmodule
