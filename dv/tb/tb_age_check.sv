module tb_age_check
  import tb_pkg::*;
#(
    parameter int REQUEST_BOUND = 2000,
    parameter int IO_BOUND = 2000,
    parameter int IO_LINE_CYCLES = 64,
    parameter int EVICT_CROSSBAR_WAIT = 3 * (CORES - 1),
    parameter int CLOSED_LIMIT = 64
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ CORES-1:0]   core_req_valid,
    input logic [ CORES-1:0]   core_req_ready,
    input logic [CORES*4-1:0]  core_req_opcode,
    input logic [CORES*48-1:0] core_req_addr,
    input logic [ CORES-1:0]   core_req_last,
    input logic [ CORES-1:0]   core_gnt_valid,
    input logic [ CORES-1:0]   core_gnt_ready,
    input logic [CORES*42-1:0] core_gnt_line,
    input logic [ CORES-1:0]   core_gnt_last,
    input logic [         3:0] s_axi_arid,
    input logic [        47:0] s_axi_araddr,
    input logic [         7:0] s_axi_arlen,
    input logic [         2:0] s_axi_arsize,
    input logic                s_axi_arvalid,
    input logic                s_axi_arready,
    input logic [         3:0] s_axi_rid,
    input logic                s_axi_rlast,
    input logic                s_axi_rvalid,
    input logic                s_axi_rready,
    input logic [         3:0] s_axi_awid,
    input logic [        47:0] s_axi_awaddr,
    input logic [         7:0] s_axi_awlen,
    input logic [         2:0] s_axi_awsize,
    input logic                s_axi_awvalid,
    input logic                s_axi_awready,
    input logic [         3:0] s_axi_bid,
    input logic                s_axi_bvalid,
    input logic                s_axi_bready
);

  typedef struct {
    longint start;
    logic [47:0] addr;
    longint lines;
  } io_open_t;

  // exempt for a whole run whose environment does not meet the bound's conditions, and paused
  // while a knob holds a port closed
  bit exempt = 1'b0;
  bit paused = 1'b0;
  int closed_cycles = 0;
  longint resumed = 0;
  int failures = 0;

  // requests accepted and not yet granted, by core and line
  longint core_start[logic [44:0]];
  logic [3:0] core_opcode[logic [44:0]];
  bit core_second_beat[CORES];

  // I/O transactions open, oldest first per ID
  io_open_t reads_open[16][$];
  io_open_t writes_open[16][$];

  // figures for the end of the run
  longint core_peak[16];
  longint io_read_peak = 0;
  longint io_write_peak = 0;
  int evict_wait_peak = 0;
  longint requests_seen = 0;
  longint io_seen = 0;

  initial if ($test$plusargs("no_age_check")) exempt = 1'b1;

  function automatic longint since(input longint start);
    return cycle - (start > resumed ? start : resumed);
  endfunction

  // An unaligned burst may touch one line more than its byte count covers.
  function automatic longint burst_lines(input logic [47:0] addr, input logic [7:0] len,
                                         input logic [2:0] size);
    longint bytes;
    bytes = (longint'(len) + 1) << size;
    return (bytes + 63) / 64 + 1;
  endfunction

  function automatic void late(input int core, input logic [47:0] addr, input string text);
    failures++;
    if (failures <= 8) yl2_ref_fail(core, longint'(addr), text);
  endfunction

  function automatic void clear();
    core_start.delete();
    core_opcode.delete();
    for (int core = 0; core < CORES; core++) core_second_beat[core] = 1'b0;
    for (int id = 0; id < 16; id++) begin
      reads_open[id].delete();
      writes_open[id].delete();
    end
  endfunction

  initial clear();

  // handshakes
  always @(posedge clk) begin
    if (!rst_n) begin
      clear();
    end else begin
      for (int core = 0; core < CORES; core++) begin
        if (core_gnt_valid[core] && core_gnt_ready[core] && core_gnt_last[core]) begin
          logic [44:0] key;
          key = {3'(core), core_gnt_line[core*42+:42]};
          if (core_start.exists(key)) begin
            longint age;
            int opcode;
            age = since(core_start[key]);
            opcode = int'(core_opcode[key]);
            if (age > core_peak[opcode]) core_peak[opcode] = age;
            core_start.delete(key);
            core_opcode.delete(key);
          end
        end

        if (core_req_valid[core] && core_req_ready[core]) begin
          logic [44:0] key;
          key = {3'(core), core_req_addr[core*48+6+:42]};
          if (!core_second_beat[core]) begin
            core_start[key] = cycle;
            core_opcode[key] = core_req_opcode[core*4+:4];
            requests_seen++;
          end
          core_second_beat[core] = !core_req_last[core];
        end
      end

      if (s_axi_arvalid && s_axi_arready) begin
        io_open_t entry;
        entry.start = cycle;
        entry.addr = s_axi_araddr;
        entry.lines = burst_lines(s_axi_araddr, s_axi_arlen, s_axi_arsize);
        reads_open[s_axi_arid].push_back(entry);
        io_seen++;
      end
      if (s_axi_awvalid && s_axi_awready) begin
        io_open_t entry;
        entry.start = cycle;
        entry.addr = s_axi_awaddr;
        entry.lines = burst_lines(s_axi_awaddr, s_axi_awlen, s_axi_awsize);
        writes_open[s_axi_awid].push_back(entry);
        io_seen++;
      end
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast && reads_open[s_axi_rid].size() > 0) begin
        io_open_t entry;
        entry = reads_open[s_axi_rid].pop_front();
        if (since(entry.start) > io_read_peak) io_read_peak = since(entry.start);
      end
      if (s_axi_bvalid && s_axi_bready && writes_open[s_axi_bid].size() > 0) begin
        io_open_t entry;
        entry = writes_open[s_axi_bid].pop_front();
        if (since(entry.start) > io_write_peak) io_write_peak = since(entry.start);
      end
    end
  end

  // ages against the bounds, each request reported once
  always @(posedge clk) begin
    if (rst_n && !exempt && !paused) begin
      logic [44:0] overdue[$];
      overdue.delete();
      foreach (core_start[key])
        if (since(core_start[key]) > longint'(REQUEST_BOUND)) overdue.push_back(key);
      foreach (overdue[index]) begin
        logic [44:0] key;
        key = overdue[index];
        late(int'(key[44:42]), {key[41:0], 6'd0}, $sformatf(
             "age check: opcode %0d accepted at cycle %0d not granted within %0d cycles",
             core_opcode[key], core_start[key], REQUEST_BOUND));
        core_start.delete(key);
        core_opcode.delete(key);
      end

      for (int id = 0; id < 16; id++) begin
        if (reads_open[id].size() > 0 && since(reads_open[id][0].start) >
            longint'(IO_BOUND) + longint'(IO_LINE_CYCLES) * reads_open[id][0].lines) begin
          late(8, reads_open[id][0].addr, $sformatf(
               "age check: I/O read ID %0d accepted at cycle %0d (%0d lines) not answered within the bound",
               id, reads_open[id][0].start, reads_open[id][0].lines));
          reads_open[id][0].start = cycle;
        end
        if (writes_open[id].size() > 0 && since(writes_open[id][0].start) >
            longint'(IO_BOUND) + longint'(IO_LINE_CYCLES) * writes_open[id][0].lines) begin
          late(8, writes_open[id][0].addr, $sformatf(
               "age check: I/O write ID %0d accepted at cycle %0d (%0d lines) not answered within the bound",
               id, writes_open[id][0].start, writes_open[id][0].lines));
          writes_open[id][0].start = cycle;
        end
      end
    end
  end

  // An eviction offered to the crossbar with its bank's credit is taken within 21 cycles. These
  // signals of the core port have no top-level port, so they are read through the hierarchy.
  for (genvar c = 0; c < CORES; c++) begin : gen_evict
    wire offered = tb_top.u_top.gen_cport[c].u_cport.init_done &&
        tb_top.u_top.gen_cport[c].u_cport.core_evict_valid &&
        (!tb_top.u_top.gen_cport[c].u_cport.evict_first_q ||
         tb_top.u_top.gen_cport[c].u_cport.evict_avail[tb_top.u_top.gen_cport[c].u_cport.core_evict_addr[7:6]]);
    wire taken = tb_top.u_top.gen_cport[c].u_cport.core_evict_ready;
    wire [47:0] evict_addr = tb_top.u_top.gen_cport[c].u_cport.core_evict_addr;
    longint offered_since = -1;

    always @(posedge clk) begin
      if (!rst_n || !offered) begin
        offered_since = -1;
      end else begin
        if (offered_since < 0) offered_since = cycle;
        if (taken) begin
          if (int'(cycle - offered_since) > evict_wait_peak)
            evict_wait_peak = int'(cycle - offered_since);
          offered_since = -1;
        end else if (!exempt && !paused && cycle - offered_since >= longint'(EVICT_CROSSBAR_WAIT)) begin
          late(c, evict_addr, $sformatf(
               "age check: eviction offered with its credit at cycle %0d not taken within %0d cycles",
               offered_since, EVICT_CROSSBAR_WAIT));
          offered_since = cycle;
        end
      end
    end
  end

  final begin
    $display("AGE %s: %0d core requests, %0d I/O transactions, bound %0d cycles, %0d late",
             exempt ? "exempt" : "checked", requests_seen, io_seen, REQUEST_BOUND, failures);
    $display("AGE peak by opcode: %0d %0d %0d %0d %0d %0d %0d %0d, I/O read %0d, I/O write %0d, eviction to crossbar %0d",
             core_peak[0], core_peak[1], core_peak[2], core_peak[3], core_peak[4], core_peak[5],
             core_peak[6], core_peak[7], io_read_peak, io_write_peak, evict_wait_peak);
  end

endmodule
