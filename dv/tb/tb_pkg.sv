package tb_pkg;

  localparam int CORES = 8;
  localparam int BANKS = 4;

  // request opcodes
  localparam logic [3:0] OPC_READ_SHARED = 4'd0;
  localparam logic [3:0] OPC_READ_UNIQUE = 4'd1;
  localparam logic [3:0] OPC_UPGRADE = 4'd2;
  localparam logic [3:0] OPC_EVICT_CLEAN = 4'd3;
  localparam logic [3:0] OPC_EVICT_DIRTY = 4'd4;
  localparam logic [3:0] OPC_READ_UNCACHED = 4'd5;
  localparam logic [3:0] OPC_WRITE_UNCACHED = 4'd6;
  localparam logic [3:0] OPC_ATOMIC = 4'd7;

  // atomic operations
  localparam int AMO_SWAP = 0;
  localparam int AMO_ADD = 1;
  localparam int AMO_AND = 2;
  localparam int AMO_OR = 3;
  localparam int AMO_XOR = 4;
  localparam int AMO_MIN = 5;
  localparam int AMO_MAX = 6;
  localparam int AMO_MINU = 7;
  localparam int AMO_MAXU = 8;

  // L1 line states
  localparam int ST_I = 0;
  localparam int ST_S = 1;
  localparam int ST_E = 2;
  localparam int ST_M = 3;

  // commands for the L1 models
  localparam int CMD_LOAD = 0;
  localparam int CMD_STORE = 1;
  localparam int CMD_READ_UNCACHED = 2;
  localparam int CMD_WRITE_UNCACHED = 3;
  localparam int CMD_ATOMIC = 4;
  localparam int CMD_EVICT = 5;
  localparam int CMD_FLUSH = 6;
  localparam int CMD_EVICT_ANYWAY = 7;

  typedef struct packed {
    logic [3:0]  kind;
    logic [47:0] addr;
    logic [63:0] mask;
    logic        two_beats;
    logic [3:0]  amo_op;
    logic        amo_size;
    logic [63:0] operand;
    logic        dirty;
  } cmd_t;

  cmd_t cmd_queue[CORES][$];

  // stimulus knobs, per core
  bit random_on[CORES];
  int issue_pct[CORES];
  int load_pct[CORES];
  int store_pct[CORES];
  int evict_pct[CORES];
  int read_uncached_pct[CORES];
  int write_uncached_pct[CORES];
  int atomic_pct[CORES];
  int snoop_ready_pct[CORES];
  int grant_ready_pct[CORES];
  int ack_delay_max[CORES];
  bit grant_hold[CORES];
  int capacity[CORES];
  int max_outstanding[CORES];
  int write_full_pct[CORES];
  int stride_pct[CORES];
  int error_pct[CORES];

  logic [63:0] last_load[CORES];

  // shared line pool of the random stimulus
  logic [41:0] pool[$];

  // Lines holding injected poison take no WriteUncached, because the outcome of a write over a
  // poisoned beat is not stated.
  logic [41:0] error_pool[$];
  bit error_lines[logic [41:0]];

  // stride streams run in regions of their own
  longint stream_loads = 0;

  int seed = 1;
  int amo_enabled = 1;
  longint cycle = 0;

  // reference model
  import "DPI-C" function void yl2_ref_init(
    input int seed,
    input int amo_en
  );
  import "DPI-C" function void yl2_ref_cycle(input longint now);
  import "DPI-C" function int yl2_ref_errors();
  import "DPI-C" function void yl2_ref_fail(
    input int core,
    input longint addr,
    input string text
  );
  import "DPI-C" function void yl2_ref_issue(
    input int core,
    input int opcode,
    input longint addr,
    input bit [511:0] data,
    input bit [63:0] mask,
    input int amo_op,
    input int amo_size
  );
  import "DPI-C" function void yl2_ref_grant(
    input int core,
    input longint line,
    input int opcode,
    input int state,
    input int has_data,
    input int error,
    input bit [511:0] data,
    input int poison
  );
  import "DPI-C" function void yl2_ref_snoop(
    input int core,
    input longint line,
    input int opcode,
    input int state_after,
    input int has_data
  );
  import "DPI-C" function void yl2_ref_owner_line(
    input int core,
    input longint line,
    input bit [511:0] data,
    input int poison
  );
  import "DPI-C" function void yl2_ref_load(
    input int core,
    input longint addr,
    input longint value,
    input int poison
  );
  import "DPI-C" function int yl2_ref_l1_state(
    input int core,
    input longint line
  );
  import "DPI-C" function int yl2_ref_line_count();
  import "DPI-C" function longint yl2_ref_line_at(input int index);
  import "DPI-C" function void yl2_ref_poison_beats(
    input longint line,
    input int beats
  );
  import "DPI-C" function void yl2_ref_line_undefined(input longint line);
  import "DPI-C" function void yl2_ref_state_lost(input longint line);
  import "DPI-C" function void yl2_ref_final(
    input longint line,
    input bit [511:0] data,
    input int poison,
    input int check_poison,
    input string where
  );

  // L1 model state and behaviour, one object per tb_l1 instance
  class tb_l1_model;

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
    int core_id;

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

    // stride stream
    logic [35:0] stream_region;
    int stream_offset;
    int stream_stride;
    int stream_left;

    // statistics
    longint grants = 0;
    longint snoops = 0;
    longint stores = 0;
    longint load_hits = 0;

    function int random32();
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 7;
      rng_state ^= rng_state << 17;
      return int'(rng_state[31:0] & 32'h7fffffff);
    endfunction

    function int random_below(input int limit);
      if (limit <= 1) return 0;
      return random32() % limit;
    endfunction

    function bit chance(input int pct);
      if (pct >= 100) return 1'b1;
      if (pct <= 0) return 1'b0;
      return random_below(100) < pct;
    endfunction

    function logic [63:0] random64();
      return {32'(random32()), 32'(random32()) ^ 32'(random32() << 1)};
    endfunction

    function void error(input logic [47:0] addr, input string text);
      yl2_ref_fail(core_id, longint'(addr), text);
    endfunction

    function bit held(input logic [41:0] line);
      return lines.exists(line) && lines[line].state != 2'(ST_I);
    endfunction

    function int outstanding();
      return pending.size();
    endfunction

    function bit ack_waiting(input logic [41:0] line);
      foreach (ack_queue[i]) if (ack_queue[i].line == line) return 1'b1;
      return 1'b0;
    endfunction

    // message queue
    function void send(input logic [3:0] opcode, input logic [47:0] addr,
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

    function void issue(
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

    function void evict(input logic [41:0] line);
      line_t entry;
      entry = lines[line];
      lines.delete(line);
      if (entry.state == 2'(ST_M))
        issue(OPC_EVICT_DIRTY, {line, 6'd0}, entry.data, '0, entry.poison, 1'b1, '0, 1'b0, 1'b1, 1'b0,
              '0);
      else issue(OPC_EVICT_CLEAN, {line, 6'd0}, '0, '0, '0, 1'b0, '0, 1'b0, 1'b0, 1'b0, '0);
    endfunction

    // a line without a request that can be given up
    function bit pick_victim(output logic [41:0] victim);
      logic [41:0] choices[$];
      foreach (lines[line])
      if (lines[line].state != 2'(ST_I) && !pending.exists(line)) choices.push_back(line);
      if (choices.size() == 0) return 1'b0;
      victim = choices[random_below(choices.size())];
      return 1'b1;
    endfunction

    function bit make_room();
      logic [41:0] victim;
      if (lines.size() < capacity[core_id]) return 1'b1;
      if (outstanding() >= max_outstanding[core_id]) return 1'b0;
      if (!pick_victim(victim)) return 1'b0;
      evict(victim);
      return 1'b1;
    endfunction

    function void do_store(input logic [47:0] addr);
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

    function void do_load(input logic [47:0] addr);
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
    function bit clear_line(input logic [41:0] line);
      if (pending.exists(line)) return 1'b0;
      if (!held(line)) begin
        if (lines.exists(line)) lines.delete(line);
        return 1'b1;
      end
      if (outstanding() >= max_outstanding[core_id]) return 1'b0;
      evict(line);
      return 1'b0;
    endfunction

    function bit execute(input cmd_t command);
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

    // next access of the stride stream, in a fresh 4 KiB region once the stream has run out
    function void stride_command();
      cmd_t command;
      int next;
      next = stream_offset + stream_stride;
      if (stream_left <= 0 || next < 0 || next > 63) begin
        int strides[8] = '{1, 1, 2, 3, 4, -1, -2, -3};
        stream_region = 36'(random64());
        stream_stride = strides[random_below(8)];
        stream_offset = stream_stride > 0 ? random_below(8) : 63 - random_below(8);
        stream_left = 8 + random_below(16);
        next = stream_offset;
      end
      command = '0;
      command.kind = chance(20) ? 4'(CMD_STORE) : 4'(CMD_LOAD);
      command.addr = {stream_region, 6'(next), 3'(random_below(8)), 3'd0};
      if (pending.exists(command.addr[47:6])) return;
      if (execute(command)) begin
        stream_offset = next;
        stream_left--;
        stream_loads++;
      end
    endfunction

    // random command on the shared pool
    function void random_command();
      cmd_t command;
      logic [41:0] line;
      int roll;
      int total;
      if (pool.size() == 0) return;
      if (chance(stride_pct[core_id])) begin
        stride_command();
        return;
      end
      if (error_pool.size() > 0 && chance(error_pct[core_id]))
        line = error_pool[random_below(error_pool.size())];
      else line = pool[random_below(pool.size())];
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
      end else if (roll < total - atomic_pct[core_id] && error_lines.exists(line)) begin
        command.kind = 4'(CMD_READ_UNCACHED);
      end else if (roll < total - atomic_pct[core_id]) begin
        command.kind = 4'(CMD_WRITE_UNCACHED);
        if (chance(write_full_pct[core_id])) begin
          command.two_beats = 1'b1;
          command.mask = '1;
        end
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
    function void take_snoop(input logic [41:0] snp_line, input logic snp_opcode);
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
    function void take_grant(input logic [41:0] gnt_line, input logic [3:0] gnt_opcode,
                             input logic [1:0] gnt_state, input logic gnt_has_data,
                             input logic gnt_error, input logic [511:0] data,
                             input logic [1:0] poison);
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

    function void report();
      $display("  core %0d: %0d grants, %0d snoops, %0d stores, %0d load hits", core_id, grants, snoops,
               stores, load_hits);
    endfunction

    function void dump();
      foreach (pending[line])
      $display("  core %0d: opcode %0d to line %h outstanding", core_id, pending[line].opcode, line);
      $display("  core %0d: %0d lines, %0d messages to send, %0d snoop responses, %0d acks", core_id,
               lines.size(), send_queue.size(), response_queue.size(), ack_queue.size());
    endfunction

    function void reset_model();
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
      stream_left = 0;
      rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 8) ^ longint'(core_id) ^ 64'd1;
    endfunction

  endclass

  function automatic void default_knobs();
    for (int core = 0; core < CORES; core++) begin
      random_on[core] = 1'b0;
      issue_pct[core] = 50;
      load_pct[core] = 40;
      store_pct[core] = 35;
      evict_pct[core] = 5;
      read_uncached_pct[core] = 8;
      write_uncached_pct[core] = 6;
      atomic_pct[core] = 6;
      snoop_ready_pct[core] = 100;
      grant_ready_pct[core] = 100;
      ack_delay_max[core] = 0;
      grant_hold[core] = 1'b0;
      capacity[core] = 64;
      max_outstanding[core] = 8;
      write_full_pct[core] = 0;
      stride_pct[core] = 0;
      error_pct[core] = 0;
      cmd_queue[core].delete();
    end
    pool.delete();
    error_pool.delete();
    error_lines.delete();
  endfunction

  function automatic void push(input int core, input int kind, input logic [47:0] addr);
    cmd_t command;
    command = '0;
    command.kind = 4'(kind);
    command.addr = addr;
    command.mask = '1;
    command.two_beats = 1'b1;
    cmd_queue[core].push_back(command);
  endfunction

  function automatic void push_write(input int core, input logic [47:0] addr,
                                     input logic [63:0] mask, input bit two_beats);
    cmd_t command;
    command = '0;
    command.kind = 4'(CMD_WRITE_UNCACHED);
    command.addr = addr;
    command.mask = mask;
    command.two_beats = two_beats;
    cmd_queue[core].push_back(command);
  endfunction

  function automatic void push_atomic(input int core, input logic [47:0] addr, input int op,
                                      input bit size64, input logic [63:0] operand);
    cmd_t command;
    command = '0;
    command.kind = 4'(CMD_ATOMIC);
    command.addr = addr;
    command.amo_op = 4'(op);
    command.amo_size = size64;
    command.operand = operand;
    cmd_queue[core].push_back(command);
  endfunction

  function automatic void push_evict_anyway(input int core, input logic [47:0] addr,
                                            input bit dirty);
    cmd_t command;
    command = '0;
    command.kind = 4'(CMD_EVICT_ANYWAY);
    command.addr = addr;
    command.dirty = dirty;
    cmd_queue[core].push_back(command);
  endfunction

  // line address from bank, set and tag
  function automatic logic [41:0] make_line(input int bank, input int set, input longint tag,
                                            input int set_bits);
    logic [41:0] line;
    line = 42'(tag) << (2 + set_bits);
    line |= 42'(set) << 2;
    line |= 42'(bank);
    return line;
  endfunction

endpackage
