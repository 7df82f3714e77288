// The core number is a port, not a parameter, so that Verilator compiles one model for all eight
// cores.
module tb_l1 (
    input  int           core_id,
    input  logic         clk,
    input  logic         rst_n,
    output logic         req_valid,
    input  logic         req_ready,
    output logic [  3:0] req_opcode,
    output logic [ 47:0] req_addr,
    output logic [  3:0] req_amo_op,
    output logic         req_amo_size,
    output logic         req_two_beats,
    output logic [255:0] req_data,
    output logic [ 31:0] req_mask,
    output logic         req_poison,
    output logic         req_last,
    input  logic         snp_valid,
    output logic         snp_ready,
    input  logic         snp_opcode,
    input  logic [ 41:0] snp_line,
    output logic         srsp_valid,
    input  logic         srsp_ready,
    output logic [ 41:0] srsp_line,
    output logic         srsp_state,
    output logic         srsp_has_data,
    output logic [255:0] srsp_data,
    output logic         srsp_poison,
    output logic         srsp_last,
    input  logic         gnt_valid,
    output logic         gnt_ready,
    input  logic [ 41:0] gnt_line,
    input  logic [  3:0] gnt_opcode,
    input  logic [  1:0] gnt_state,
    input  logic         gnt_has_data,
    input  logic         gnt_error,
    input  logic [255:0] gnt_data,
    input  logic         gnt_poison,
    input  logic         gnt_last,
    output logic         ack_valid,
    input  logic         ack_ready,
    output logic [ 41:0] ack_line,
    output logic         busy
);

  import tb_pkg::*;

  typedef struct packed {
    logic [1:0]   state;
    logic [1:0]   poison;
    logic [63:0]  written;
    logic [511:0] data;
  } line_t;

  typedef struct packed {
    logic [3:0]   opcode;
    logic [47:0]  addr;
    logic         store;
    logic [47:0]  access_addr;
    logic [511:0] data;
    logic [1:0]   poison;
  } pending_t;

  typedef struct packed {
    logic [3:0]   opcode;
    logic [47:0]  addr;
    logic [3:0]   amo_op;
    logic         amo_size;
    logic         two_beats;
    logic [511:0] data;
    logic [63:0]  mask;
    logic [1:0]   poison;
    logic         beats;
  } message_t;

  typedef struct packed {
    logic [41:0]  line;
    logic         state;
    logic         has_data;
    logic [511:0] data;
    logic [1:0]   poison;
  } response_t;

  typedef struct packed {
    logic [41:0] line;
    longint      due;
  } ack_t;

  // lines held or reserved for a fill, and requests outstanding
  line_t lines[logic [41:0]];
  pending_t pending[logic [41:0]];

  message_t send_queue[$];
  response_t response_queue[$];
  ack_t ack_queue[$];
  bit send_beat;
  bit response_beat;

  // grant beat 0
  bit grant_beat;
  logic [255:0] grant_data0;
  logic grant_poison0;
  logic [41:0] grant_line0;
  logic [3:0] grant_opcode0;

  longint store_sequence;
  longint write_sequence;
  longint rng_state;

  // statistics
  longint grants = 0;
  longint snoops = 0;
  longint stores = 0;
  longint load_hits = 0;

  function automatic int random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state[31:0] & 32'h7fffffff);
  endfunction

  function automatic int random_below(input int limit);
    if (limit <= 1) return 0;
    return random32() % limit;
  endfunction

  function automatic bit chance(input int pct);
    if (pct >= 100) return 1'b1;
    if (pct <= 0) return 1'b0;
    return random_below(100) < pct;
  endfunction

  function automatic logic [63:0] random64();
    return {32'(random32()), 32'(random32()) ^ 32'(random32() << 1)};
  endfunction

  function automatic void error(input logic [47:0] addr, input string text);
    yl2_ref_fail(core_id, longint'(addr), text);
  endfunction

  function automatic bit held(input logic [41:0] line);
    return lines.exists(line) && lines[line].state != 2'(ST_I);
  endfunction

  function automatic int outstanding();
    return pending.size();
  endfunction

  function automatic bit ack_waiting(input logic [41:0] line);
    foreach (ack_queue[i]) if (ack_queue[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // message queue
  function automatic void send(input logic [3:0] opcode, input logic [47:0] addr,
                               input logic [511:0] data, input logic [63:0] mask,
                               input logic [1:0] poison, input bit beats, input logic [3:0] amo_op,
                               input bit amo_size, input bit two_beats);
    message_t message;
    message.opcode = opcode;
    message.addr = addr;
    message.data = data;
    message.mask = mask;
    message.poison = poison;
    message.beats = beats;
    message.amo_op = amo_op;
    message.amo_size = amo_size;
    message.two_beats = two_beats;
    send_queue.push_back(message);
  endfunction

  function automatic void issue(
      input logic [3:0] opcode, input logic [47:0] addr, input logic [511:0] data,
      input logic [63:0] mask, input logic [1:0] poison, input bit beats, input logic [3:0] amo_op,
      input bit amo_size, input bit two_beats, input bit store, input logic [47:0] access_addr);
    pending_t entry;
    entry.opcode = opcode;
    entry.addr = addr;
    entry.store = store;
    entry.access_addr = access_addr;
    entry.data = data;
    entry.poison = poison;
    pending[addr[47:6]] = entry;
    yl2_ref_issue(core_id, int'(opcode), longint'(addr), data, mask, int'(amo_op), int'(amo_size));
    send(opcode, addr, data, mask, poison, beats, amo_op, amo_size, two_beats);
  endfunction

  function automatic void evict(input logic [41:0] line);
    line_t entry;
    entry = lines[line];
    lines.delete(line);
    if (entry.state == 2'(ST_M))
      issue(OPC_EVICT_DIRTY, {line, 6'd0}, entry.data, '0, entry.poison, 1'b1, '0, 1'b0, 1'b1, 1'b0,
            '0);
    else issue(OPC_EVICT_CLEAN, {line, 6'd0}, '0, '0, '0, 1'b0, '0, 1'b0, 1'b0, 1'b0, '0);
  endfunction

  // a line without a request that can be given up
  function automatic bit pick_victim(output logic [41:0] victim);
    logic [41:0] choices[$];
    foreach (lines[line])
    if (lines[line].state != 2'(ST_I) && !pending.exists(line)) choices.push_back(line);
    if (choices.size() == 0) return 1'b0;
    victim = choices[random_below(choices.size())];
    return 1'b1;
  endfunction

  function automatic bit make_room();
    logic [41:0] victim;
    if (lines.size() < capacity[core_id]) return 1'b1;
    if (outstanding() >= max_outstanding[core_id]) return 1'b0;
    if (!pick_victim(victim)) return 1'b0;
    evict(victim);
    return 1'b1;
  endfunction

  function automatic void do_store(input logic [47:0] addr);
    logic [41:0] line;
    int word;
    line_t entry;
    line  = addr[47:6];
    word  = int'(addr[5:3]);
    entry = lines[line];
    store_sequence++;
    entry.data[64*word+:64] = {4'hA, 4'(core_id), 56'(store_sequence)};
    entry.state = 2'(ST_M);
    if (entry.poison[word/4]) begin
      entry.written[8*word+:8] = 8'hff;
      if (&entry.written[32*(word/4)+:32]) begin
        entry.poison[word/4] = 1'b0;
        entry.written[32*(word/4)+:32] = '0;
      end
    end
    lines[line] = entry;
    stores++;
    yl2_ref_owner_line(core_id, longint'(line), entry.data, int'(entry.poison));
  endfunction

  function automatic void do_load(input logic [47:0] addr);
    line_t entry;
    int word;
    entry = lines[addr[47:6]];
    word  = int'(addr[5:3]);
    load_hits++;
    last_load[core_id] = entry.data[64*word+:64];
    yl2_ref_load(core_id, longint'(addr), longint'(entry.data[64*word+:64]),
                 int'(entry.poison[word/4]));
  endfunction

  // uncached and atomic requests need the line out of this L1 first
  function automatic bit clear_line(input logic [41:0] line);
    if (pending.exists(line)) return 1'b0;
    if (!held(line)) begin
      if (lines.exists(line)) lines.delete(line);
      return 1'b1;
    end
    if (outstanding() >= max_outstanding[core_id]) return 1'b0;
    evict(line);
    return 1'b0;
  endfunction

  function automatic bit execute(input cmd_t command);
    logic [ 41:0] line;
    logic [511:0] data;
    logic [ 63:0] mask;
    line = command.addr[47:6];
    case (int'(command.kind))
      CMD_LOAD: begin
        if (pending.exists(line)) return 1'b0;
        if (held(line)) begin
          do_load(command.addr);
          return 1'b1;
        end
        if (outstanding() >= max_outstanding[core_id] || !make_room()) return 1'b0;
        if (outstanding() >= max_outstanding[core_id]) return 1'b0;
        lines[line] = '0;
        issue(OPC_READ_SHARED, {line, 6'd0}, '0, '0, '0, 1'b0, '0, 1'b0, 1'b0, 1'b0, command.addr);
        return 1'b1;
      end

      CMD_STORE: begin
        if (pending.exists(line)) return 1'b0;
        if (held(line) && lines[line].state >= 2'(ST_E)) begin
          do_store(command.addr);
          return 1'b1;
        end
        if (outstanding() >= max_outstanding[core_id]) return 1'b0;
        if (held(line)) begin
          issue(OPC_UPGRADE, {line, 6'd0}, '0, '0, '0, 1'b0, '0, 1'b0, 1'b0, 1'b1, command.addr);
          return 1'b1;
        end
        if (!make_room()) return 1'b0;
        if (outstanding() >= max_outstanding[core_id]) return 1'b0;
        lines[line] = '0;
        issue(OPC_READ_UNIQUE, {line, 6'd0}, '0, '0, '0, 1'b0, '0, 1'b0, 1'b0, 1'b1, command.addr);
        return 1'b1;
      end

      CMD_READ_UNCACHED: begin
        if (!clear_line(line) || outstanding() >= max_outstanding[core_id]) return 1'b0;
        issue(OPC_READ_UNCACHED, {line, 6'd0}, '0, '0, '0, 1'b0, '0, 1'b0, 1'b0, 1'b0, '0);
        return 1'b1;
      end

      CMD_WRITE_UNCACHED: begin
        if (!clear_line(line) || outstanding() >= max_outstanding[core_id]) return 1'b0;
        mask = command.mask;
        if (!command.two_beats) mask = command.addr[5] ? {mask[63:32], 32'd0} : {32'd0, mask[31:0]};
        for (int word = 0; word < 8; word++) begin
          write_sequence++;
          data[64*word+:64] = {4'hB, 4'(core_id), 56'(write_sequence)};
        end
        issue(OPC_WRITE_UNCACHED, command.addr, data, mask, '0, command.two_beats, '0, 1'b0,
              command.two_beats, 1'b0, '0);
        return 1'b1;
      end

      CMD_ATOMIC: begin
        logic [47:0] addr;
        if (!clear_line(line) || outstanding() >= max_outstanding[core_id]) return 1'b0;
        addr = command.addr;
        addr[1:0] = 2'd0;
        if (command.amo_size) addr[2] = 1'b0;
        data = '0;
        if (command.amo_size) data[8*addr[5:0]+:64] = command.operand;
        else data[8*addr[5:0]+:32] = command.operand[31:0];
        issue(OPC_ATOMIC, addr, data, '0, '0, 1'b0, command.amo_op, command.amo_size, 1'b0, 1'b0,
              '0);
        return 1'b1;
      end

      CMD_EVICT: begin
        if (pending.exists(line)) return 1'b0;
        if (!held(line)) return 1'b1;
        if (outstanding() >= max_outstanding[core_id]) return 1'b0;
        evict(line);
        return 1'b1;
      end

      // an eviction of a line this L1 does not hold, whose data the L2 must discard
      CMD_EVICT_ANYWAY: begin
        if (pending.exists(line) || held(line)) return 1'b0;
        if (outstanding() >= max_outstanding[core_id]) return 1'b0;
        if (lines.exists(line)) lines.delete(line);
        for (int word = 0; word < 8; word++)
        data[64*word+:64] = 64'hDEAD_0000_0000_0000 | 64'(word);
        if (command.dirty)
          issue(OPC_EVICT_DIRTY, {line, 6'd0}, data, '0, '0, 1'b1, '0, 1'b0, 1'b1, 1'b0, '0);
        else issue(OPC_EVICT_CLEAN, {line, 6'd0}, '0, '0, '0, 1'b0, '0, 1'b0, 1'b0, 1'b0, '0);
        return 1'b1;
      end

      CMD_FLUSH: begin
        logic [41:0] victims[$];
        foreach (lines[held_line])
        if (lines[held_line].state != 2'(ST_I) && !pending.exists(held_line))
          victims.push_back(held_line);
        foreach (victims[i]) begin
          if (outstanding() >= max_outstanding[core_id]) break;
          evict(victims[i]);
        end
        return lines.size() == 0 && pending.size() == 0;
      end

      default: return 1'b1;
    endcase
  endfunction

  // random command on the shared pool
  function automatic void random_command();
    cmd_t command;
    logic [41:0] line;
    int roll;
    int total;
    if (pool.size() == 0) return;
    line = pool[random_below(pool.size())];
    if (pending.exists(line)) return;

    command = '0;
    command.addr = {line, 3'(random_below(8)), 3'd0};
    command.mask = random64();
    command.two_beats = chance(50);
    total = load_pct[core_id] + store_pct[core_id] + evict_pct[core_id] + read_uncached_pct[core_id] +
        write_uncached_pct[core_id] + atomic_pct[core_id];
    roll = random_below(total);
    if (roll < load_pct[core_id]) begin
      command.kind = 4'(CMD_LOAD);
    end else if (roll < load_pct[core_id] + store_pct[core_id]) begin
      command.kind = 4'(CMD_STORE);
    end else if (roll < total - read_uncached_pct[core_id] - write_uncached_pct[core_id] -
                 atomic_pct[core_id]) begin
      command.kind = 4'(CMD_EVICT);
    end else if (held(line)) begin
      command.kind = 4'(CMD_LOAD);
    end else if (roll < total - write_uncached_pct[core_id] - atomic_pct[core_id]) begin
      command.kind = 4'(CMD_READ_UNCACHED);
    end else if (roll < total - atomic_pct[core_id]) begin
      command.kind = 4'(CMD_WRITE_UNCACHED);
    end else begin
      command.kind = 4'(CMD_ATOMIC);
      command.amo_op = 4'(random_below(9));
      command.amo_size = chance(50);
      command.addr[2] = command.amo_size ? 1'b0 : 1'(random_below(2));
      command.operand = random64();
      if (command.operand[31:0] == 0) command.operand[0] = 1'b1;
    end
    if (command.mask == '0) command.mask[0] = 1'b1;
    void'(execute(command));
  endfunction

  // snoop: answered from the line, the eviction buffer or as absent
  function automatic void take_snoop();
    response_t response;
    logic [41:0] line;
    line = snp_line;
    snoops++;
    if (ack_waiting(line))
      error({line, 6'd0}, "snoop delivered before the acknowledgement of its grant");
    response.line = line;
    response.state = 1'b0;
    response.has_data = 1'b0;
    response.data = '0;
    response.poison = '0;

    if (pending.exists(
            line
        ) && (pending[line].opcode == OPC_EVICT_CLEAN ||
              pending[line].opcode == OPC_EVICT_DIRTY)) begin
      if (pending[line].opcode == OPC_EVICT_DIRTY) begin
        response.has_data = 1'b1;
        response.data = pending[line].data;
        response.poison = pending[line].poison;
      end
    end else if (held(line)) begin
      line_t entry;
      entry = lines[line];
      if (entry.state == 2'(ST_M)) begin
        response.has_data = 1'b1;
        response.data = entry.data;
        response.poison = entry.poison;
      end
      if (snp_opcode) begin
        response.state = 1'b1;
        entry.state = 2'(ST_S);
        lines[line] = entry;
      end else if (pending.exists(line)) begin
        entry.state = 2'(ST_I);
        lines[line] = entry;
      end else begin
        lines.delete(line);
      end
    end
    yl2_ref_snoop(core_id, longint'(line), int'(snp_opcode), int'(response.state),
                  int'(response.has_data));
    response_queue.push_back(response);
  endfunction

  // grant, after its last beat
  function automatic void take_grant(input logic [511:0] data, input logic [1:0] poison);
    pending_t entry;
    logic [41:0] line;
    line = gnt_line;
    grants++;
    if (!pending.exists(line)) begin
      error({line, 6'd0}, $sformatf("grant opcode %0d for a line with no request", gnt_opcode));
      return;
    end
    entry = pending[line];
    yl2_ref_grant(core_id, longint'(line), int'(gnt_opcode), int'(gnt_state), int'(gnt_has_data),
                  int'(gnt_error), data, int'(poison));
    pending.delete(line);

    case (entry.opcode)
      OPC_READ_SHARED, OPC_READ_UNIQUE, OPC_UPGRADE: begin
        line_t installed;
        ack_t  ack;
        if (gnt_state != 2'(ST_S) && gnt_state != 2'(ST_E)) begin
          if (lines.exists(line)) lines.delete(line);
          return;
        end
        installed = lines.exists(line) ? lines[line] : '0;
        if (gnt_has_data) begin
          installed.data = data;
          installed.poison = poison;
          installed.written = '0;
        end
        installed.state = gnt_state;
        lines[line] = installed;
        ack.line = line;
        ack.due = cycle + longint'(random_below(ack_delay_max[core_id] + 1));
        ack_queue.push_back(ack);
        if (entry.store && gnt_state == 2'(ST_E)) do_store(entry.access_addr);
        if (entry.opcode == OPC_READ_SHARED)
          last_load[core_id] = installed.data[64*entry.access_addr[5:3]+:64];
      end
      default: ;
    endcase
  endfunction

  function automatic void drive_request();
    message_t message;
    if (send_queue.size() == 0) begin
      req_valid <= 1'b0;
      return;
    end
    message = send_queue[0];
    req_valid <= 1'b1;
    req_opcode <= message.opcode;
    req_addr <= message.addr;
    req_amo_op <= message.amo_op;
    req_amo_size <= message.amo_size;
    req_two_beats <= message.two_beats;
    req_last <= !message.beats || send_beat;
    if (message.beats) begin
      req_data   <= message.data[256*send_beat+:256];
      req_mask   <= message.mask[32*send_beat+:32];
      req_poison <= message.poison[send_beat];
    end else begin
      req_data   <= message.data[256*message.addr[5]+:256];
      req_mask   <= message.mask[32*message.addr[5]+:32];
      req_poison <= message.poison[message.addr[5]];
    end
  endfunction

  function automatic void drive_response();
    response_t response;
    if (response_queue.size() == 0) begin
      srsp_valid <= 1'b0;
      return;
    end
    response = response_queue[0];
    srsp_valid <= 1'b1;
    srsp_line <= response.line;
    srsp_state <= response.state;
    srsp_has_data <= response.has_data;
    srsp_data <= response.data[256*response_beat+:256];
    srsp_poison <= response.poison[response_beat];
    srsp_last <= !response.has_data || response_beat;
  endfunction

  function automatic void report();
    $display("  core %0d: %0d grants, %0d snoops, %0d stores, %0d load hits", core_id, grants, snoops,
             stores, load_hits);
  endfunction

  function automatic void dump();
    foreach (pending[line])
    $display("  core %0d: opcode %0d to line %h outstanding", core_id, pending[line].opcode, line);
    $display("  core %0d: %0d lines, %0d messages to send, %0d snoop responses, %0d acks", core_id,
             lines.size(), send_queue.size(), response_queue.size(), ack_queue.size());
  endfunction

  function automatic void reset_model();
    lines.delete();
    pending.delete();
    send_queue.delete();
    response_queue.delete();
    ack_queue.delete();
    send_beat = 1'b0;
    response_beat = 1'b0;
    grant_beat = 1'b0;
    store_sequence = 0;
    write_sequence = 0;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 8) ^ longint'(core_id) ^ 64'd1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_model();
      req_valid <= 1'b0;
      req_opcode <= '0;
      req_addr <= '0;
      req_amo_op <= '0;
      req_amo_size <= 1'b0;
      req_two_beats <= 1'b0;
      req_data <= '0;
      req_mask <= '0;
      req_poison <= 1'b0;
      req_last <= 1'b0;
      snp_ready <= 1'b0;
      srsp_valid <= 1'b0;
      srsp_line <= '0;
      srsp_state <= 1'b0;
      srsp_has_data <= 1'b0;
      srsp_data <= '0;
      srsp_poison <= 1'b0;
      srsp_last <= 1'b0;
      gnt_ready <= 1'b0;
      ack_valid <= 1'b0;
      ack_line <= '0;
      busy <= 1'b0;
    end else begin
      // request beats sent
      if (req_valid && req_ready) begin
        if (req_last) begin
          void'(send_queue.pop_front());
          send_beat = 1'b0;
        end else begin
          send_beat = 1'b1;
        end
      end

      // grant beats
      if (gnt_valid && gnt_ready) begin
        if (!gnt_has_data) begin
          if (grant_beat) error({gnt_line, 6'd0}, "grant without data inside a two-beat grant");
          grant_beat = 1'b0;
          take_grant('0, '0);
        end else if (!grant_beat) begin
          if (gnt_last) error({gnt_line, 6'd0}, "last set on beat 0 of a grant with data");
          grant_beat = 1'b1;
          grant_data0 = gnt_data;
          grant_poison0 = gnt_poison;
          grant_line0 = gnt_line;
          grant_opcode0 = gnt_opcode;
        end else begin
          if (!gnt_last) error({gnt_line, 6'd0}, "last missing on beat 1 of a grant");
          if (gnt_line != grant_line0 || gnt_opcode != grant_opcode0)
            error({gnt_line, 6'd0}, "grant header changed between beats");
          grant_beat = 1'b0;
          take_grant({gnt_data, grant_data0}, {gnt_poison, grant_poison0});
        end
      end

      // snoops after grants, so a snoop that overtakes an acknowledgement is seen
      if (snp_valid && snp_ready) take_snoop();

      if (srsp_valid && srsp_ready) begin
        if (srsp_last) begin
          void'(response_queue.pop_front());
          response_beat = 1'b0;
        end else begin
          response_beat = 1'b1;
        end
      end

      if (ack_valid && ack_ready) void'(ack_queue.pop_front());

      // stimulus
      if (cmd_queue[core_id].size() > 0) begin
        if (execute(cmd_queue[core_id][0])) void'(cmd_queue[core_id].pop_front());
      end else if (random_on[core_id] && chance(issue_pct[core_id])) begin
        random_command();
      end

      // outputs for the next cycle
      drive_request();
      drive_response();
      if (ack_queue.size() > 0 && ack_queue[0].due <= cycle) begin
        ack_valid <= 1'b1;
        ack_line  <= ack_queue[0].line;
      end else begin
        ack_valid <= 1'b0;
      end
      snp_ready <= chance(snoop_ready_pct[core_id]);
      gnt_ready <= !grant_hold[core_id] && chance(grant_ready_pct[core_id]);
      busy <= pending.size() != 0 || send_queue.size() != 0 || response_queue.size() != 0 ||
          ack_queue.size() != 0 || cmd_queue[core_id].size() != 0 || grant_beat;
    end
  end

endmodule
