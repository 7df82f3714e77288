// The bank number is a port, so that Verilator compiles one model for the four banks.
module tb_axi_mem (
    input  int           bank_id,
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  4:0] awid,
    input  logic [ 47:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         awvalid,
    output logic         awready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    input  logic         wuser,
    input  logic         wvalid,
    output logic         wready,
    output logic [  4:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  4:0] arid,
    input  logic [ 47:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic         arvalid,
    output logic         arready,
    output logic [  4:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         ruser,
    output logic         rvalid,
    input  logic         rready
);

  localparam int MAX_READS = 32;
  localparam int MAX_WRITES = 16;
  localparam int REORDER_JITTER = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_ATTR = 4'b0011;

  // knobs
  int read_latency = 20;
  int write_latency = 20;
  int ready_pct = 100;
  bit hold_b = 1'b0;
  int err_pct = 0;
  bit reorder = 1'b0;
  bit stop_on_error = 1'b1;
  int b_gap = 0;

  // per-line write controls: B held after W, B answered SLVERR, data stored only at B
  bit hold_b_line[logic [41:0]];
  bit error_b_line[logic [41:0]];
  bit commit_at_b = 1'b0;

  // per-line read latency, in place of read_latency
  int read_latency_line[logic [41:0]];

  longint clock_count = 0;
  longint garbage_sequence = 0;

  // statistics
  longint cycles = 0;
  longint r_beats = 0;
  longint reads_accepted = 0;
  longint writes_accepted = 0;
  longint read_errors = 0;
  longint write_errors = 0;
  longint reads_outstanding_sum = 0;
  int reads_outstanding_peak = 0;
  int writes_outstanding_peak = 0;
  longint writes_answered = 0;
  int errors = 0;

  typedef struct {
    logic [4:0]   id;
    logic [41:0]  line;
    longint       due;
    logic [1:0]   resp;
    logic [511:0] data;
    logic [1:0]   poison;
    bit           own_latency;
  } read_t;

  typedef struct {
    logic [4:0]  id;
    logic [41:0] line;
    longint      accepted;
  } write_addr_t;

  typedef struct {
    logic [511:0] data;
    logic [1:0]   poison;
    longint       accepted;
  } write_data_t;

  typedef struct {
    logic [4:0]   id;
    logic [41:0]  line;
    longint       due;
    logic [1:0]   resp;
    logic [511:0] data;
    logic [1:0]   poison;
    bit           deferred;
  } write_resp_t;

  // storage, only lines that were written
  logic [511:0] line_data[logic [41:0]];
  logic [1:0] line_poison[logic [41:0]];

  // transactions in flight
  read_t read_queue[$];
  write_addr_t aw_queue[$];
  write_data_t w_queue[$];
  write_resp_t b_queue[$];
  bit read_id_busy[32];
  int write_line_busy[logic [41:0]];
  int reads_outstanding = 0;
  int writes_outstanding = 0;

  // channel state
  read_t r_current;
  bit r_active = 1'b0;
  bit r_shown = 1'b0;
  bit r_beat = 1'b0;
  write_resp_t b_current;
  bit b_active = 1'b0;
  bit b_shown = 1'b0;
  bit w_beat = 1'b0;
  longint b_next = 0;
  logic [255:0] w_first_data;
  logic w_first_poison;

  function automatic logic [511:0] initial_line(input logic [41:0] line);
    logic [511:0] value;
    for (int word = 0; word < 8; word++) begin
      logic [47:0] address;
      address = {line, 6'd0} + 48'(8 * word);
      value[64*word+:64] = {16'hC0DE, address};
    end
    return value;
  endfunction

  // a write answered with an error leaves the line undefined, so memory takes words that no
  // requester wrote
  function automatic logic [511:0] garbage_line();
    logic [511:0] value;
    for (int word = 0; word < 8; word++) begin
      garbage_sequence++;
      value[64*word+:64] = {16'hE44E, 48'(garbage_sequence)};
    end
    return value;
  endfunction

  function automatic logic [511:0] read_line(input logic [41:0] line);
    if (line_data.exists(line)) return line_data[line];
    return initial_line(line);
  endfunction

  function automatic logic [1:0] read_line_poison(input logic [41:0] line);
    if (line_poison.exists(line)) return line_poison[line];
    return 2'b00;
  endfunction

  function automatic logic [255:0] peek_beat(input logic [47:0] addr);
    logic [511:0] value;
    value = read_line(addr[47:6]);
    return value[256*addr[5]+:256];
  endfunction

  function automatic bit peek_poison(input logic [47:0] addr);
    logic [1:0] poison;
    poison = read_line_poison(addr[47:6]);
    return poison[addr[5]];
  endfunction

  function automatic void poke_beat(input logic [47:0] addr, input logic [255:0] data,
                                    input bit poison);
    logic [511:0] value;
    logic [  1:0] flags;
    value = read_line(addr[47:6]);
    flags = read_line_poison(addr[47:6]);
    value[256*addr[5]+:256] = data;
    flags[addr[5]] = poison;
    line_data[addr[47:6]] = value;
    line_poison[addr[47:6]] = flags;
  endfunction

  function automatic void clear_contents();
    line_data.delete();
    line_poison.delete();
  endfunction

  function automatic void clear_stats();
    cycles = 0;
    writes_outstanding_peak = 0;
    writes_answered = 0;
    r_beats = 0;
    reads_accepted = 0;
    writes_accepted = 0;
    read_errors = 0;
    write_errors = 0;
    reads_outstanding_sum = 0;
    reads_outstanding_peak = 0;
  endfunction

  // the write of a line has its address and data in and waits for its B
  function automatic bit write_waiting_b(input logic [41:0] line);
    foreach (b_queue[i]) if (b_queue[i].line == line) return 1'b1;
    return b_active && b_current.line == line;
  endfunction

  // data of that write, for tests that need memory's copy to differ from it
  function automatic logic [511:0] waiting_write_data(input logic [41:0] line);
    foreach (b_queue[i]) if (b_queue[i].line == line) return b_queue[i].data;
    if (b_active && b_current.line == line) return b_current.data;
    return '0;
  endfunction

  function automatic void hold_line(input logic [41:0] line, input bit hold);
    if (hold) hold_b_line[line] = 1'b1;
    else if (hold_b_line.exists(line)) hold_b_line.delete(line);
  endfunction

  function automatic void line_read_latency(input logic [41:0] line, input int latency);
    if (latency > 0) read_latency_line[line] = latency;
    else if (read_latency_line.exists(line)) read_latency_line.delete(line);
  endfunction

  function automatic void error_line(input logic [41:0] line, input bit error);
    if (error) error_b_line[line] = 1'b1;
    else if (error_b_line.exists(line)) error_b_line.delete(line);
  endfunction

  function automatic bit idle();
    return reads_outstanding == 0 && writes_outstanding == 0 && w_queue.size() == 0 && !w_beat;
  endfunction

  function automatic void violation(input string what, input logic [47:0] address);
    errors++;
    $display("tb_axi_mem bank %0d cycle %0d time %0t addr %h: protocol error: %s", bank_id,
             clock_count, $time, address, what);
    if (stop_on_error) $fatal(1, "tb_axi_mem bank %0d stopped on a protocol error", bank_id);
  endfunction

  function automatic longint at_least_one(input int value);
    return (value < 1) ? 64'd1 : longint'(value);
  endfunction

  function automatic bit chance(input int pct);
    if (pct >= 100) return 1'b1;
    if (pct <= 0) return 1'b0;
    return $urandom_range(99) < pct;
  endfunction

  function automatic void check_address(input string channel, input logic [47:0] address,
                                        input logic [7:0] len, input logic [2:0] size,
                                        input logic [1:0] burst, input logic [3:0] cache,
                                        input logic [2:0] prot);
    if (address[7:6] != 2'(bank_id)) violation({channel, " address of another bank"}, address);
    if (address[5:0] != 6'd0) violation({channel, " address not line aligned"}, address);
    if (len != 8'd1) violation($sformatf("%s len %0d, expected 1", channel, len), address);
    if (size != 3'd5) violation($sformatf("%s size %0d, expected 5", channel, size), address);
    if (burst != BURST_INCR)
      violation($sformatf("%s burst %0d, not INCR", channel, burst), address);
    if (cache != CACHE_ATTR)
      violation($sformatf("%s cache %b, expected 0011", channel, cache), address);
    if (prot != 3'b000) violation($sformatf("%s prot %b, expected 000", channel, prot), address);
  endfunction

  // address read
  function automatic void accept_read();
    read_t entry;
    check_address("AR", araddr, arlen, arsize, arburst, arcache, arprot);
    if (read_id_busy[arid]) violation($sformatf("read ID %0d already outstanding", arid), araddr);
    if (reads_outstanding >= MAX_READS) violation("more than 32 reads outstanding", araddr);
    if (write_line_busy.exists(araddr[47:6]))
      violation("read of a line whose write is outstanding", araddr);

    entry.id   = arid;
    entry.line = araddr[47:6];
    entry.own_latency = read_latency_line.exists(entry.line);
    entry.due = clock_count +
        at_least_one(entry.own_latency ? read_latency_line[entry.line] : read_latency);
    if (reorder) entry.due += longint'($urandom_range(REORDER_JITTER));
    entry.data   = read_line(entry.line);
    entry.poison = read_line_poison(entry.line);
    entry.resp   = RESP_OKAY;
    if (err_pct > 0 && chance(err_pct)) begin
      entry.resp = ($urandom_range(1) == 0) ? RESP_SLVERR : RESP_DECERR;
      read_errors++;
    end
    read_queue.push_back(entry);
    read_id_busy[arid] = 1'b1;
    reads_outstanding++;
    reads_accepted++;
  endfunction

  // address write
  function automatic void accept_write_addr();
    write_addr_t entry;
    check_address("AW", awaddr, awlen, awsize, awburst, awcache, awprot);
    if (awid >= 5'd16) violation($sformatf("write ID %0d above 15", awid), awaddr);
    if (writes_outstanding >= MAX_WRITES) violation("more than 16 writes outstanding", awaddr);
    if (write_line_busy.exists(awaddr[47:6]))
      violation("second write of a line while one is outstanding", awaddr);

    entry.id = awid;
    entry.line = awaddr[47:6];
    entry.accepted = clock_count;
    aw_queue.push_back(entry);
    if (write_line_busy.exists(entry.line)) write_line_busy[entry.line]++;
    else write_line_busy[entry.line] = 1;
    writes_outstanding++;
    writes_accepted++;
    if (writes_outstanding > writes_outstanding_peak) writes_outstanding_peak = writes_outstanding;
  endfunction

  // write data
  function automatic void accept_write_beat();
    write_data_t entry;
    if (wstrb != '1) violation($sformatf("wstrb %h not all ones", wstrb), 48'd0);
    if (!w_beat) begin
      if (wlast) violation("wlast on the first beat", 48'd0);
      w_first_data = wdata;
      w_first_poison = wuser;
      w_beat = 1'b1;
    end else begin
      if (!wlast) violation("wlast missing on the second beat", 48'd0);
      entry.data = {wdata, w_first_data};
      entry.poison = {wuser, w_first_poison};
      entry.accepted = clock_count;
      w_queue.push_back(entry);
      w_beat = 1'b0;
    end
  endfunction

  // the write takes effect once both its address and its data are in
  function automatic void commit_writes();
    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      write_addr_t address;
      write_data_t data;
      write_resp_t response;
      address = aw_queue.pop_front();
      data = w_queue.pop_front();

      response.id = address.id;
      response.line = address.line;
      response.due = ((address.accepted > data.accepted) ? address.accepted : data.accepted) +
          at_least_one(write_latency);
      if (reorder) response.due += longint'($urandom_range(REORDER_JITTER));
      response.resp = RESP_OKAY;
      response.data = data.data;
      response.poison = data.poison;
      response.deferred = commit_at_b;
      if ((err_pct > 0 && chance(err_pct)) || error_b_line.exists(address.line)) begin
        response.resp = RESP_SLVERR;
        response.data = garbage_line();
        response.poison = 2'b00;
        write_errors++;
      end
      if (!commit_at_b) begin
        line_data[address.line] = response.data;
        line_poison[address.line] = response.poison;
      end
      b_queue.push_back(response);
    end
  endfunction

  // next read response, oldest first unless reordering
  // A read of a line with its own latency is passed over until it is due, so it delays no other.
  function automatic void choose_read();
    int candidates[$];
    int pick;
    if (reorder) begin
      for (int i = 0; i < read_queue.size(); i++)
      if (read_queue[i].due <= clock_count + 1) candidates.push_back(i);
    end else begin
      for (int i = 0; i < read_queue.size(); i++) begin
        if (read_queue[i].due <= clock_count + 1) begin
          candidates.push_back(i);
          break;
        end
        if (!read_queue[i].own_latency) break;
      end
    end
    if (candidates.size() == 0) return;
    pick = candidates[$urandom_range(candidates.size()-1)];
    r_current = read_queue[pick];
    read_queue.delete(pick);
    r_active = 1'b1;
    r_beat   = 1'b0;
  endfunction

  // next write response, in order within an ID
  // A held line is passed over, so without reordering the oldest write not held goes next.
  // With b_gap set, two responses are offered at least that many cycles apart.
  function automatic void choose_write();
    int candidates[$];
    int pick;
    bit older_same_id;
    if (clock_count + 1 < b_next) return;
    for (int i = 0; i < b_queue.size(); i++) begin
      older_same_id = 1'b0;
      for (int j = 0; j < i; j++) if (b_queue[j].id == b_queue[i].id) older_same_id = 1'b1;
      if (hold_b_line.exists(b_queue[i].line)) continue;
      if (b_queue[i].due <= clock_count + 1 && !older_same_id) candidates.push_back(i);
      if (!reorder) break;
    end
    if (candidates.size() == 0) return;
    pick = candidates[$urandom_range(candidates.size()-1)];
    b_current = b_queue[pick];
    b_queue.delete(pick);
    b_active = 1'b1;
    b_next = clock_count + 1 + longint'(b_gap);
  endfunction

  function automatic void reset_state();
    read_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    write_line_busy.delete();
    foreach (read_id_busy[i]) read_id_busy[i] = 1'b0;
    reads_outstanding = 0;
    writes_outstanding = 0;
    r_active = 1'b0;
    r_shown = 1'b0;
    r_beat = 1'b0;
    b_active = 1'b0;
    b_shown = 1'b0;
    w_beat = 1'b0;
    b_next = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_state();
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      ruser <= 1'b0;
    end else begin
      clock_count++;
      cycles++;

      // transfers of this edge
      if (arvalid && arready) accept_read();
      if (awvalid && awready) accept_write_addr();
      if (wvalid && wready) accept_write_beat();
      commit_writes();

      if (rvalid && !rready) violation("R beat not accepted", {r_current.line, 6'd0});
      if (rvalid && rready) begin
        r_beats++;
        r_shown = 1'b0;
        if (!r_beat) begin
          r_beat = 1'b1;
        end else begin
          r_active = 1'b0;
          read_id_busy[r_current.id] = 1'b0;
          reads_outstanding--;
        end
      end

      if (bvalid && bready) begin
        b_active = 1'b0;
        b_shown  = 1'b0;
        writes_outstanding--;
        writes_answered++;
        if (b_current.resp != RESP_OKAY) tb_pkg::yl2_ref_line_undefined(longint'(b_current.line));
        if (b_current.deferred) begin
          line_data[b_current.line] = b_current.data;
          line_poison[b_current.line] = b_current.poison;
        end
        if (write_line_busy.exists(b_current.line)) begin
          write_line_busy[b_current.line]--;
          if (write_line_busy[b_current.line] == 0) write_line_busy.delete(b_current.line);
        end
      end

      reads_outstanding_sum += longint'(reads_outstanding);
      if (reads_outstanding > reads_outstanding_peak) reads_outstanding_peak = reads_outstanding;

      // responses for the next cycle
      if (!r_active) choose_read();
      if (r_active && !r_shown) r_shown = chance(ready_pct);
      if (!b_active && !hold_b) choose_write();
      if (b_active && !b_shown && !hold_b) b_shown = chance(ready_pct);

      rvalid <= r_shown;
      rid <= r_current.id;
      rdata <= r_current.data[256*r_beat+:256];
      rresp <= r_current.resp;
      ruser <= r_current.poison[r_beat];
      rlast <= r_beat;
      bvalid <= b_shown;
      bid <= b_current.id;
      bresp <= b_current.resp;
      arready <= chance(ready_pct);
      awready <= chance(ready_pct);
      wready <= chance(ready_pct);
    end
  end

  // nothing may be offered while the block is held in reset
  // The check starts at the second edge in reset. A reset already low at the first edge gives the
  // block's synchronized reset no falling edge in simulation, so its flops clear only at that edge.
  bit reset_edge_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && reset_edge_seen && (arvalid || awvalid || wvalid))
      violation("valid asserted during reset", arvalid ? araddr : awaddr);
    reset_edge_seen <= !rst_n;
  end

endmodule
