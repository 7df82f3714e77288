module tb_mem_check
  import tb_pkg::*;
#(
    parameter int PREF_EN = 1
) (
    input logic                clk,
    input logic [ CORES-1:0]   core_req_valid,
    input logic [ CORES-1:0]   core_req_ready,
    input logic [CORES*4-1:0]  core_req_opcode,
    input logic [CORES*48-1:0] core_req_addr,
    input logic [        47:0] s_axi_awaddr,
    input logic [         7:0] s_axi_awlen,
    input logic [         2:0] s_axi_awsize,
    input logic [         1:0] s_axi_awburst,
    input logic                s_axi_awvalid,
    input logic                s_axi_awready,
    input logic [        47:0] s_axi_araddr,
    input logic [         7:0] s_axi_arlen,
    input logic [         2:0] s_axi_arsize,
    input logic [         1:0] s_axi_arburst,
    input logic                s_axi_arvalid,
    input logic                s_axi_arready,
    input logic [ BANKS*48-1:0] m_axi_araddr,
    input logic [ BANKS-1:0]   m_axi_arvalid,
    input logic [ BANKS-1:0]   m_axi_arready
);

  localparam int PREF_DEGREE_MAX = 8;
  localparam int REGION_LINES = 64;

  // lines asked for by a core or the I/O port, and lines a prefetcher could reach
  bit requested[logic [41:0]];
  logic [REGION_LINES-1:0] reach[logic [35:0]];

  // training history of each core per 4 KiB region
  int last_offset[CORES][logic [35:0]];
  int last_delta[CORES][logic [35:0]];

  longint reads_checked = 0;

  // bursts with no effect send no line request
  function automatic void add_burst(input logic [47:0] addr, input logic [7:0] len,
                                    input logic [2:0] size, input logic [1:0] burst);
    longint bytes;
    longint beats;
    longint first;
    longint last;
    bytes = longint'(1) << size;
    beats = longint'(len) + 1;
    if (burst == 2'd3 || size > 3'd5) return;
    case (burst)
      2'd0: begin
        first = longint'(addr);
        last  = (longint'(addr) & ~(bytes - 1)) + bytes - 1;
      end
      2'd1: begin
        first = longint'(addr);
        last  = (longint'(addr) & ~(bytes - 1)) + beats * bytes - 1;
        if ((first >> 12) != (last >> 12)) return;
      end
      default: begin
        if (!(beats inside {2, 4, 8, 16}) || (longint'(addr) & (bytes - 1)) != 0) return;
        first = longint'(addr) & ~(beats * bytes - 1);
        last  = first + beats * bytes - 1;
      end
    endcase
    for (longint line = first >> 6; line <= last >> 6; line++) requested[42'(line)] = 1'b1;
  endfunction

  // Prefetch training as the Prefetch section states it. A candidate needs a stride seen twice
  // in a row, and only the stride, the region and the largest degree bound it here, so the LRU
  // table, the record of prefetched lines and PREF_CTRL are left out.
  function automatic void train(input int core, input logic [47:0] addr);
    logic [35:0] region;
    int offset;
    int delta;
    region = addr[47:12];
    offset = int'(addr[11:6]);
    if (!last_offset[core].exists(region)) begin
      last_offset[core][region] = offset;
      return;
    end
    delta = offset - last_offset[core][region];
    if (delta == 0) return;
    if (last_delta[core].exists(region) && last_delta[core][region] == delta) begin
      if (!reach.exists(region)) reach[region] = '0;
      for (int k = 1; k <= PREF_DEGREE_MAX; k++)
        if (offset + k * delta >= 0 && offset + k * delta < REGION_LINES)
          reach[region][offset+k*delta] = 1'b1;
    end
    last_delta[core][region] = delta;
    last_offset[core][region] = offset;
  endfunction

  function automatic bit prefetch_reach(input logic [41:0] line);
    logic [35:0] region;
    region = line[41:6];
    return PREF_EN != 0 && reach.exists(region) && reach[region][line[5:0]];
  endfunction

  // reads are checked ahead of the requests of the same edge, which cannot have caused them
  always @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++)
      if (m_axi_arvalid[bank] && m_axi_arready[bank]) begin
        logic [41:0] line;
        line = m_axi_araddr[bank*48+6+:42];
        reads_checked++;
        if (!requested.exists(line) && !prefetch_reach(line))
          yl2_ref_fail(-1, longint'({line, 6'd0}), $sformatf(
                       "bank %0d reads a line that no requester asked for or prefetcher could reach",
                       bank));
      end

    for (int core = 0; core < CORES; core++)
      if (core_req_valid[core] && core_req_ready[core]) begin
        logic [3:0] opcode;
        logic [47:0] addr;
        opcode = core_req_opcode[core*4+:4];
        addr = core_req_addr[core*48+:48];
        if (opcode != OPC_EVICT_CLEAN && opcode != OPC_EVICT_DIRTY) requested[addr[47:6]] = 1'b1;
        if (opcode == OPC_READ_SHARED || opcode == OPC_READ_UNIQUE) train(core, addr);
      end

    if (s_axi_arvalid && s_axi_arready)
      add_burst(s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst);
    if (s_axi_awvalid && s_axi_awready)
      add_burst(s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst);
  end

endmodule
