  localparam int ERR_DATA_CORRECTED = 0;
  localparam int ERR_DATA_UNCORRECTABLE = 1;
  localparam int ERR_DIR_CORRECTED = 2;
  localparam int ERR_DIR_FATAL = 3;
  localparam int ERR_READ_RESPONSE = 5;
  localparam int ERR_WORD_BITS = 39;
  localparam int ERR_STUCK_CYCLES = 400;

  // event numbers of the counters
  localparam int ERR_EVENTS = 15;
  localparam int ERR_EVENT_TAG_CORRECTED = 9;
  localparam int ERR_EVENT_STATE_CORRECTED = 11;
  localparam int ERR_EVENT_DATA_CORRECTED = 13;

  typedef struct {
    int bank;
    int kind;
    logic [47:0] addr;
    longint cycle;
  } err_event_t;

  typedef struct {
    int core;
    logic [41:0] line;
    logic [3:0] opcode;
    logic [1:0] state;
    bit has_data;
    logic [511:0] data;
    logic [1:0] poison;
    longint cycle;
  } err_grant_t;

  err_event_t err_events[$];
  err_grant_t err_grants[$];
  int err_reads[logic [41:0]];
  int err_writes[logic [41:0]];
  logic [255:0] err_beat0_data[CORES];
  logic err_beat0_poison[CORES];
  bit err_in_grant[CORES];
  longint err_next_tag = 7000;

  // error events of the banks
  function automatic void err_watch_bank(input int bank, input logic valid, input logic [3:0] kind,
                                         input logic [47:0] addr);
    err_event_t event_entry;
    if (!valid) return;
    event_entry.bank = bank;
    event_entry.kind = int'(kind);
    event_entry.addr = addr;
    event_entry.cycle = cycle_count;
    err_events.push_back(event_entry);
  endfunction

  // corrected errors are counted, not logged, so they are taken from the event counts
  // without an address, and checks of corrected kinds match the bank alone
  function automatic int err_event_increment(input logic [44:0] counts, input int event_index);
    int width;
    int total;
    width = $bits(counts) / ERR_EVENTS;
    total = 0;
    for (int position = 0; position < width; position++)
      if (counts[event_index*width+position]) total += 1 << position;
    return total;
  endfunction

  function automatic void err_watch_counts(input int bank, input logic [44:0] counts);
    err_event_t event_entry;
    event_entry.bank = bank;
    event_entry.addr = '0;
    event_entry.cycle = cycle_count;
    event_entry.kind = ERR_DIR_CORRECTED;
    repeat (err_event_increment(counts, ERR_EVENT_TAG_CORRECTED) +
            err_event_increment(counts, ERR_EVENT_STATE_CORRECTED))
      err_events.push_back(event_entry);
    event_entry.kind = ERR_DATA_CORRECTED;
    repeat (err_event_increment(counts, ERR_EVENT_DATA_CORRECTED)) err_events.push_back(event_entry);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      err_watch_counts(0, u_top.gen_bank[0].u_bank.bk_event);
      err_watch_counts(1, u_top.gen_bank[1].u_bank.bk_event);
      err_watch_counts(2, u_top.gen_bank[2].u_bank.bk_event);
      err_watch_counts(3, u_top.gen_bank[3].u_bank.bk_event);
      err_watch_bank(0, u_top.gen_bank[0].u_bank.bk_err_valid, u_top.gen_bank[0].u_bank.bk_err_kind,
                     u_top.gen_bank[0].u_bank.bk_err_addr);
      err_watch_bank(1, u_top.gen_bank[1].u_bank.bk_err_valid, u_top.gen_bank[1].u_bank.bk_err_kind,
                     u_top.gen_bank[1].u_bank.bk_err_addr);
      err_watch_bank(2, u_top.gen_bank[2].u_bank.bk_err_valid, u_top.gen_bank[2].u_bank.bk_err_kind,
                     u_top.gen_bank[2].u_bank.bk_err_addr);
      err_watch_bank(3, u_top.gen_bank[3].u_bank.bk_err_valid, u_top.gen_bank[3].u_bank.bk_err_kind,
                     u_top.gen_bank[3].u_bank.bk_err_addr);
    end
  end

  // grants and memory traffic
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < CORES; core++) begin
        err_grant_t grant;
        if (!(core_gnt_valid[core] && core_gnt_ready[core])) continue;
        if (core_gnt_has_data[core] && !err_in_grant[core]) begin
          err_beat0_data[core] = core_gnt_data[core*256+:256];
          err_beat0_poison[core] = core_gnt_poison[core];
          err_in_grant[core] = 1'b1;
          continue;
        end
        grant.core = core;
        grant.line = core_gnt_line[core*42+:42];
        grant.opcode = core_gnt_opcode[core*4+:4];
        grant.state = core_gnt_state[core*2+:2];
        grant.has_data = core_gnt_has_data[core];
        grant.data = '0;
        grant.poison = '0;
        if (core_gnt_has_data[core]) begin
          grant.data = {core_gnt_data[core*256+:256], err_beat0_data[core]};
          grant.poison = {core_gnt_poison[core], err_beat0_poison[core]};
        end
        grant.cycle = cycle_count;
        err_in_grant[core] = 1'b0;
        err_grants.push_back(grant);
      end

      for (int bank = 0; bank < BANKS; bank++) begin
        logic [41:0] line;
        if (m_axi_arvalid[bank] && m_axi_arready[bank]) begin
          line = m_axi_araddr[bank*48+6+:42];
          err_reads[line] = err_reads.exists(line) ? err_reads[line] + 1 : 1;
        end
        if (m_axi_awvalid[bank] && m_axi_awready[bank]) begin
          line = m_axi_awaddr[bank*48+6+:42];
          err_writes[line] = err_writes.exists(line) ? err_writes[line] + 1 : 1;
        end
      end
    end else begin
      for (int core = 0; core < CORES; core++) err_in_grant[core] = 1'b0;
    end
  end

  class error_tests;

    static function bit err_corrected(input int kind);
      return kind == ERR_DATA_CORRECTED || kind == ERR_DIR_CORRECTED;
    endfunction

    static function logic [47:0] err_address(input int bank, input int set, input int word);
      err_next_tag++;
      return address(bank, set % SETS, err_next_tag, word);
    endfunction

    static function int err_bank(input logic [47:0] addr);
      return int'(addr[7:6]);
    endfunction

    static function int err_set(input logic [47:0] addr);
      return int'((addr >> 8) & 48'(SETS - 1));
    endfunction

    static function int err_count(input int bank, input int kind, input logic [41:0] line,
                                  input longint since);
      int count;
      count = 0;
      foreach (err_events[i])
      if (err_events[i].bank == bank && err_events[i].kind == kind &&
          (err_corrected(kind) || err_events[i].addr[47:6] == line) && err_events[i].cycle >= since)
        count++;
      return count;
    endfunction

    static function int err_count_set(input int bank, input int kind, input int set,
                                      input longint since);
      int count;
      count = 0;
      foreach (err_events[i])
      if (err_events[i].bank == bank && err_events[i].kind == kind &&
          (err_corrected(kind) || err_set(err_events[i].addr) == set) &&
          err_events[i].cycle >= since)
        count++;
      return count;
    endfunction

    static function int err_count_any(input int bank, input int kind, input longint since);
      int count;
      count = 0;
      foreach (err_events[i])
      if (err_events[i].bank == bank && err_events[i].kind == kind && err_events[i].cycle >= since)
        count++;
      return count;
    endfunction

    static function bit err_find_grant(input int core, input logic [41:0] line,
                                       input longint since, output err_grant_t grant);
      for (int i = err_grants.size() - 1; i >= 0; i--)
      if (err_grants[i].core == core && err_grants[i].line == line && err_grants[i].cycle >= since)
      begin
        grant = err_grants[i];
        return 1'b1;
      end
      return 1'b0;
    endfunction

    static function void err_expect_grant(input int core, input logic [47:0] addr,
                                          input longint since, input logic [1:0] poison,
                                          input string what);
      err_grant_t grant;
      if (!err_find_grant(core, addr[47:6], since, grant)) begin
        yl2_ref_fail(core, longint'(addr), $sformatf("%s: no grant seen", what));
        return;
      end
      if (!grant.has_data)
        yl2_ref_fail(core, longint'(addr), $sformatf("%s: grant without data", what));
      else if (grant.poison != poison)
        yl2_ref_fail(core, longint'(addr), $sformatf(
                     "%s: grant poison %b, expected %b (cycle %0d)", what, grant.poison, poison,
                     grant.cycle));
    endfunction

    // a corrected data error is only counted, so its event need not carry the tag
    static function void err_expect_event(input int kind, input logic [47:0] addr,
                                          input longint since, input bit full_address,
                                          input string what);
      if (full_address && err_count(err_bank(addr), kind, addr[47:6], since) != 0) return;
      if (!full_address && err_count_set(err_bank(addr), kind, err_set(addr), since) != 0) return;
      yl2_ref_fail(-1, longint'(addr), $sformatf(
                   "%s: no error event of kind %0d logged with the %s", what, kind,
                   full_address ? "line address" : "line's set"));
      foreach (err_events[i])
      if (err_events[i].cycle >= since)
        $display("  bank %0d logged kind %0d addr %h at cycle %0d", err_events[i].bank,
                 err_events[i].kind, err_events[i].addr, err_events[i].cycle);
    endfunction

    static function void err_expect_no_event(input int kind, input int bank, input longint since,
                                             input string what);
      if (err_count_any(bank, kind, since) != 0)
        yl2_ref_fail(-1, 0, $sformatf("%s: %0d error events of kind %0d in bank %0d", what,
                                      err_count_any(bank, kind, since), kind, bank));
    endfunction

    // memory read errors on one bank
    static function void err_read_errors(input int bank, input int pct);
      case (bank)
        0: gen_mem[0].u_mem.err_pct = pct;
        1: gen_mem[1].u_mem.err_pct = pct;
        2: gen_mem[2].u_mem.err_pct = pct;
        default: gen_mem[3].u_mem.err_pct = pct;
      endcase
    endfunction

    static function void err_poke_beat(input logic [47:0] addr, input bit poison);
      logic [511:0] data;
      logic [1:0] flags;
      memory_line(addr[47:6], data, flags);
      case (err_bank(addr))
        0: gen_mem[0].u_mem.poke_beat(addr, data[256*addr[5]+:256], poison);
        1: gen_mem[1].u_mem.poke_beat(addr, data[256*addr[5]+:256], poison);
        2: gen_mem[2].u_mem.poke_beat(addr, data[256*addr[5]+:256], poison);
        default: gen_mem[3].u_mem.poke_beat(addr, data[256*addr[5]+:256], poison);
      endcase
    endfunction

    static function logic [511:0] err_core0_line(input logic [41:0] line);
      if (!gen_l1[0].u_l1.model.lines.exists(line)) return '0;
      return gen_l1[0].u_l1.model.lines[line].data;
    endfunction

    // back door writes
    `define ERR_DATA_FLIP(b, k) \
        (b * 4 + k): \
          u_top.gen_bank[b].u_bank.u_data.gen_sub[k].u_ram.mem[row][index] = \
              ~u_top.gen_bank[b].u_bank.u_data.gen_sub[k].u_ram.mem[row][index];

    static function void err_data_flip(input int bank, input int sub, input int row,
                                       input int index);
      case (bank * 4 + sub)
        `ERR_DATA_FLIP(0, 0)
        `ERR_DATA_FLIP(0, 1)
        `ERR_DATA_FLIP(0, 2)
        `ERR_DATA_FLIP(0, 3)
        `ERR_DATA_FLIP(1, 0)
        `ERR_DATA_FLIP(1, 1)
        `ERR_DATA_FLIP(1, 2)
        `ERR_DATA_FLIP(1, 3)
        `ERR_DATA_FLIP(2, 0)
        `ERR_DATA_FLIP(2, 1)
        `ERR_DATA_FLIP(2, 2)
        `ERR_DATA_FLIP(2, 3)
        `ERR_DATA_FLIP(3, 0)
        `ERR_DATA_FLIP(3, 1)
        `ERR_DATA_FLIP(3, 2)
        `ERR_DATA_FLIP(3, 3)
        default: ;
      endcase
    endfunction

    `undef ERR_DATA_FLIP

    static function void err_tag_write(input int bank, input int set, input int index,
                                       input bit value);
      case (bank)
        0: u_top.gen_bank[0].u_bank.u_dir.u_tag_ram.mem[set][index] = value;
        1: u_top.gen_bank[1].u_bank.u_dir.u_tag_ram.mem[set][index] = value;
        2: u_top.gen_bank[2].u_bank.u_dir.u_tag_ram.mem[set][index] = value;
        default: u_top.gen_bank[3].u_bank.u_dir.u_tag_ram.mem[set][index] = value;
      endcase
    endfunction

    // location of one data word of a line present in the L2
    static function bit err_data_place(input logic [47:0] addr, input int beat, output int sub,
                                       output int row);
      int way;
      logic [DIR_BITS-1:0] dir;
      if (!dir_lookup(addr[47:6], way, dir)) begin
        yl2_ref_fail(-1, longint'(addr), "line to corrupt is not in the L2");
        return 1'b0;
      end
      sub = err_set(addr) & 3;
      row = ((err_set(addr) >> 2) << 5) | (way << 1) | beat;
      return 1'b1;
    endfunction

    static function logic [ERR_WORD_BITS-1:0] err_data_word(input logic [47:0] addr,
                                                            input int beat, input int word);
      int sub;
      int row;
      logic [511:0] value;
      if (!err_data_place(addr, beat, sub, row)) return '0;
      value = data_row(err_bank(addr), sub, row);
      return value[ERR_WORD_BITS*word+:ERR_WORD_BITS];
    endfunction

    static function logic [ERR_WORD_BITS*8-1:0] err_data_beat(input logic [47:0] addr,
                                                              input int beat);
      int sub;
      int row;
      logic [511:0] value;
      if (!err_data_place(addr, beat, sub, row)) return '0;
      value = data_row(err_bank(addr), sub, row);
      return value[ERR_WORD_BITS*8-1:0];
    endfunction

    static function void err_flip_data(input logic [47:0] addr, input int beat, input int word,
                                       input int bit_index);
      int sub;
      int row;
      if (err_data_place(addr, beat, sub, row))
        err_data_flip(err_bank(addr), sub, row, ERR_WORD_BITS * word + bit_index);
    endfunction

    static function logic [63:0] err_tag_word(input logic [47:0] addr, input int way);
      logic [2047:0] row;
      logic [63:0] mask;
      row  = tag_row(err_bank(addr), err_set(addr));
      mask = (64'd1 << tag_word_bits) - 1;
      return 64'(row >> (way * tag_word_bits)) & mask;
    endfunction

    // evicts a line from the L2 with fills of other lines of its set
    static task err_push_out(input logic [47:0] addr, input int core);
      int way;
      logic [DIR_BITS-1:0] dir;
      for (int round = 0; round < 12; round++) begin
        wait_idle(20);
        if (!dir_lookup(addr[47:6], way, dir)) return;
        for (int index = 0; index < 8; index++) begin
          logic [47:0] other;
          other = err_address(err_bank(addr), err_set(addr), 0);
          push(core, CMD_LOAD, other);
          push(core, CMD_EVICT, other);
        end
      end
      wait_idle(20);
      if (dir_lookup(addr[47:6], way, dir))
        yl2_ref_fail(-1, longint'(addr), "line still in the L2 after 96 fills of its set");
    endtask

    static function void err_expect_memory(input logic [47:0] addr, input logic [1:0] poison,
                                           input logic [511:0] data, input logic [7:0] words,
                                           input string what);
      logic [511:0] seen;
      logic [1:0] seen_poison;
      memory_line(addr[47:6], seen, seen_poison);
      if (seen_poison != poison)
        yl2_ref_fail(-1, longint'(addr), $sformatf(
                     "%s: memory poison %b, expected %b", what, seen_poison, poison));
      for (int word = 0; word < 8; word++)
      if (words[word] && seen[64*word+:64] != data[64*word+:64])
        yl2_ref_fail(-1, longint'({addr[47:6], 3'(word), 3'd0}), $sformatf(
                     "%s: memory word %h, expected %h", what, seen[64*word+:64], data[64*word+:64]));
    endfunction

    static task err_wait_grant(input int core, input logic [47:0] addr, input longint since,
                               input int limit);
      err_grant_t grant;
      for (int count = 0; count < limit; count++) begin
        if (err_find_grant(core, addr[47:6], since, grant)) return;
        @(posedge clk);
      end
      yl2_ref_fail(core, longint'(addr), $sformatf("no grant within %0d cycles", limit));
    endtask

    // fill answered with a read error, partial store, write-back of the poison
    static task test_err_axi_poison();
      logic [47:0] addr;
      logic [47:0] uncached;
      logic [511:0] stored;
      longint start;

      addr  = err_address(1, 9, 0);
      start = cycle_count;
      err_read_errors(1, 100);
      yl2_ref_poison_beats(longint'(addr[47:6]), 'b11);
      push(0, CMD_LOAD, addr);
      wait_idle(16);
      err_read_errors(1, 0);
      err_expect_grant(0, addr, start, 2'b11, "fill with a read error");
      if (err_count_any(1, ERR_READ_RESPONSE, start) == 0)
        yl2_ref_fail(-1, longint'(addr), "read response error not logged");

      // beat 0 rewritten by the core, beat 1 stays poisoned
      for (int word = 0; word < 4; word++) push(0, CMD_STORE, {addr[47:6], 3'(word), 3'd0});
      wait_idle(16);
      stored = err_core0_line(addr[47:6]);
      if (gen_l1[0].u_l1.model.lines[addr[47:6]].poison != 2'b10)
        yl2_ref_fail(0, longint'(addr), "L1 model did not clear the poison of the rewritten beat");
      push(0, CMD_EVICT, addr);
      wait_idle(16);
      check_dir(addr, 8'b0, -1, 1, "poisoned line after EvictDirty");

      start = cycle_count;
      push(2, CMD_LOAD, addr);
      wait_idle(16);
      err_expect_grant(2, addr, start, 2'b10, "read of the partly rewritten line");
      push(2, CMD_EVICT, addr);

      err_push_out(addr, 3);
      if (!err_writes.exists(addr[47:6]))
        yl2_ref_fail(-1, longint'(addr), "dirty poisoned line dropped without a write");
      err_expect_memory(addr, 2'b10, stored, 8'h0F, "written-back line");

      // ruser on one beat of a non-allocating read
      uncached = err_address(1, 12, 0);
      err_poke_beat({uncached[47:6], 6'd32}, 1'b1);
      yl2_ref_poison_beats(longint'(uncached[47:6]), 'b10);
      start = cycle_count;
      push(4, CMD_READ_UNCACHED, uncached);
      wait_idle(16);
      err_expect_grant(4, uncached, start, 2'b10, "ReadUncached of a line with ruser on beat 1");

      // the bank still serves misses
      push(5, CMD_STORE, err_address(1, 9, 2));
      wait_idle(16);
    endtask

    // atomics on poisoned beats write nothing
    static task test_err_atomic_poison();
      logic [47:0] addr;
      logic [47:0] owned;
      logic [ERR_WORD_BITS*8-1:0] beat_before;
      longint start;

      // miss, then hits on the poisoned beat, then the clean beat
      addr = err_address(2, 4, 0);
      err_poke_beat({addr[47:6], 6'd32}, 1'b1);
      yl2_ref_poison_beats(longint'(addr[47:6]), 'b10);
      start = cycle_count;
      push_atomic(0, {addr[47:6], 3'd5, 3'd0}, AMO_ADD, 1'b1, 64'h0000_0001_0000_0001);
      wait_idle(20);
      err_expect_grant(0, addr, start, 2'b10, "Atomic miss on a poisoned beat");
      beat_before = err_data_beat(addr, 1);

      start = cycle_count;
      push_atomic(1, {addr[47:6], 3'd6, 3'd4}, AMO_SWAP, 1'b0, 64'h0000_0000_1234_5678);
      wait_idle(20);
      err_expect_grant(1, addr, start, 2'b10, "Atomic hit on a poisoned beat");
      if (err_data_beat(addr, 1) != beat_before)
        yl2_ref_fail(1, longint'(addr), "Atomic on a poisoned beat changed the stored beat");

      start = cycle_count;
      push_atomic(2, {addr[47:6], 3'd1, 3'd0}, AMO_MAXU, 1'b1, 64'hFFFF_0000_0000_0000);
      wait_idle(20);
      err_expect_grant(2, addr, start, 2'b10, "Atomic on the clean beat of a poisoned line");
      if (err_data_beat(addr, 1) != beat_before)
        yl2_ref_fail(2, longint'(addr), "Atomic on the clean beat changed the poisoned beat");

      start = cycle_count;
      push(3, CMD_READ_UNCACHED, addr);
      wait_idle(20);
      err_expect_grant(3, addr, start, 2'b10, "read after the atomics");

      // owner holds the poisoned beat in M
      owned = err_address(2, 6, 0);
      err_poke_beat(owned, 1'b1);
      yl2_ref_poison_beats(longint'(owned[47:6]), 'b01);
      push(1, CMD_STORE, {owned[47:6], 3'd5, 3'd0});
      wait_idle(20);
      start = cycle_count;
      push_atomic(0, {owned[47:6], 3'd2, 3'd0}, AMO_XOR, 1'b1, 64'h0F0F_0F0F_0F0F_0F0F);
      wait_idle(20);
      err_expect_grant(0, owned, start, 2'b01, "Atomic on the owner's poisoned beat");
      check_dir(owned, 8'b0, -1, 1, "line after the Atomic against the owner");

      start = cycle_count;
      push(3, CMD_READ_UNCACHED, owned);
      wait_idle(20);
      err_expect_grant(3, owned, start, 2'b01, "read after the Atomic against the owner");
    endtask

    // one flipped data bit, corrected on the read and in the array
    static task test_err_data_single();
      int beats[3] = '{0, 1, 1};
      int words[3] = '{0, 7, 3};
      int bits[3] = '{0, 31, 35};
      for (int variant = 0; variant < 3; variant++) begin
        logic [47:0] addr;
        logic [ERR_WORD_BITS-1:0] good;
        longint start;
        addr = err_address(3, 2 + variant, 0);
        push(1, CMD_STORE, {addr[47:6], 3'(words[variant]), 3'd0});
        push(1, CMD_EVICT, addr);
        wait_idle(20);

        good = err_data_word(addr, beats[variant], words[variant]);
        err_flip_data(addr, beats[variant], words[variant], bits[variant]);
        start = cycle_count;
        if (variant == 2) push(0, CMD_READ_UNCACHED, addr);
        else push(0, CMD_LOAD, addr);
        wait_idle(20);

        err_expect_grant(0, addr, start, 2'b00, "read of a line with one flipped bit");
        err_expect_event(ERR_DATA_CORRECTED, addr, start, 1'b0, "single data error");
        err_expect_no_event(ERR_DATA_UNCORRECTABLE, 3, start, "single data error");
        if (err_data_word(addr, beats[variant], words[variant]) != good)
          yl2_ref_fail(-1, longint'(addr), $sformatf(
                       "array word %h after the corrected read, expected %h",
                       err_data_word(addr, beats[variant], words[variant]), good));
      end
    endtask

    // two flipped bits in one word poison the beat for good
    static task test_err_data_double();
      logic [47:0] addr;
      logic [511:0] clean_beat;
      err_grant_t grant;
      longint start;
      longint flipped;

      addr = err_address(3, 7, 0);
      push(1, CMD_STORE, {addr[47:6], 3'd5, 3'd0});
      push(1, CMD_STORE, {addr[47:6], 3'd1, 3'd0});
      push(1, CMD_EVICT, addr);
      wait_idle(20);

      err_flip_data(addr, 1, 2, 3);
      err_flip_data(addr, 1, 2, 17);
      yl2_ref_poison_beats(longint'(addr[47:6]), 'b10);
      start = cycle_count;
      push(0, CMD_LOAD, addr);
      wait_idle(20);
      err_expect_grant(0, addr, start, 2'b10, "read of a word with two flipped bits");
      err_expect_event(ERR_DATA_UNCORRECTABLE, addr, start, 1'b0, "double data error");
      flipped = start;
      clean_beat = '0;
      if (err_find_grant(0, addr[47:6], start, grant)) clean_beat = grant.data;

      push(0, CMD_EVICT, addr);
      wait_idle(20);
      start = cycle_count;
      push(2, CMD_LOAD, addr);
      wait_idle(20);
      err_expect_grant(2, addr, start, 2'b10, "second read of the poisoned beat");
      push(2, CMD_EVICT, addr);

      err_push_out(addr, 3);
      if (!err_writes.exists(addr[47:6]))
        yl2_ref_fail(-1, longint'(addr), "dirty poisoned line dropped without a write");
      err_expect_memory(addr, 2'b10, clean_beat, 8'h0F, "written-back line");

      // checked last because a failure ends the test
      err_expect_event(ERR_DATA_UNCORRECTABLE, addr, flipped, 1'b1, "double data error");
    endtask

    // one flipped bit in the tag of a line Modified in core 0
    static task test_err_tag_single();
      for (int variant = 0; variant < 3; variant++) begin
        logic [47:0] addr;
        logic [63:0] good;
        logic [511:0] owner_data;
        int way;
        int bit_index;
        logic [DIR_BITS-1:0] dir;
        longint start;

        addr = err_address(0, 3 + 2 * variant, 0);
        push(0, CMD_STORE, {addr[47:6], 3'd3, 3'd0});
        wait_idle(20);
        owner_data = err_core0_line(addr[47:6]);
        if (!dir_lookup(addr[47:6], way, dir)) begin
          yl2_ref_fail(0, longint'(addr), "line not in the L2 after the store");
          continue;
        end

        // tag bit, valid bit, top check bit
        case (variant)
          0: bit_index = 1;
          1: bit_index = TAG_BITS;
          default: bit_index = tag_word_bits - 1;
        endcase
        good = err_tag_word(addr, way);
        err_tag_write(0, err_set(addr), way * tag_word_bits + bit_index, ~good[bit_index]);
        start = cycle_count;
        push(1, CMD_STORE, {addr[47:6], 3'd4, 3'd0});
        wait_idle(20);

        err_expect_grant(1, addr, start, 2'b00, "ReadUnique after a tag upset");
        begin
          err_grant_t grant;
          if (err_find_grant(1, addr[47:6], start, grant) && grant.data != owner_data)
            yl2_ref_fail(1, longint'(addr), "ReadUnique after a tag upset missed the owner's data");
        end
        err_expect_event(ERR_DIR_CORRECTED, addr, start, 1'b1, "tag upset");
        err_expect_no_event(ERR_DIR_FATAL, 0, start, "tag upset");
        check_dir(addr, 8'b0000_0010, 1, -1, "line after the tag upset");
        if (err_tag_word(addr, way) != good)
          yl2_ref_fail(-1, longint'(addr), $sformatf(
                       "tag code word %h after the correction, expected %h", err_tag_word(addr, way),
                       good));
        check_inclusion("after a tag upset");
      end
    endtask

    // the same tag bit flipped again every cycle
    static task test_err_tag_stuck();
      logic [47:0] addr;
      logic [47:0] neighbour;
      logic [63:0] good;
      logic [511:0] owner_data;
      int way;
      int index;
      logic [DIR_BITS-1:0] dir;
      err_grant_t grant;
      longint start;
      bit granted[CORES];

      addr = err_address(0, 11, 0);
      neighbour = err_address(0, 11, 0);
      push(0, CMD_STORE, {addr[47:6], 3'd6, 3'd0});
      wait_idle(20);
      owner_data = err_core0_line(addr[47:6]);
      if (!dir_lookup(addr[47:6], way, dir)) begin
        yl2_ref_fail(0, longint'(addr), "line not in the L2 after the store");
        return;
      end
      good  = err_tag_word(addr, way);
      index = way * tag_word_bits + 2;

      // requests spaced out so that each lookup reads the faulty row from the array
      start = cycle_count;
      foreach (granted[core]) granted[core] = 1'b0;
      for (int count = 0; count < ERR_STUCK_CYCLES; count++) begin
        @(negedge clk);
        err_tag_write(0, err_set(addr), index, ~good[2]);
        case (count)
          0: push(1, CMD_STORE, {addr[47:6], 3'd0, 3'd0});
          100: push(2, CMD_LOAD, addr);
          180: push(3, CMD_READ_UNCACHED, addr);
          260: push(4, CMD_LOAD, neighbour);
          default: ;
        endcase
        for (int core = 1; core <= 4; core++)
        if (!granted[core] && err_find_grant(core, core == 4 ? neighbour[47:6] : addr[47:6], start,
                                             grant))
          granted[core] = 1'b1;
      end
      @(negedge clk);
      err_tag_write(0, err_set(addr), index, good[2]);
      wait_idle(20);

      for (int core = 1; core <= 4; core++)
      if (!granted[core])
        yl2_ref_fail(core, longint'(addr), $sformatf(
                     "request not granted while the tag bit was stuck (%0d cycles)",
                     ERR_STUCK_CYCLES));
      if (err_find_grant(1, addr[47:6], start, grant) && grant.data != owner_data)
        yl2_ref_fail(1, longint'(addr), "ReadUnique under a stuck tag bit missed the owner's data");
      if (err_count(0, ERR_DIR_CORRECTED, addr[47:6], start) < 2)
        yl2_ref_fail(-1, longint'(addr), $sformatf(
                     "%0d corrected tag errors logged for the line under a stuck bit, expected 2 or more",
                     err_count(0, ERR_DIR_CORRECTED, addr[47:6], start)));
      err_expect_no_event(ERR_DIR_FATAL, 0, start, "stuck tag bit");
      check_dir(addr, 8'b0000_0110, -1, 1, "line after the stuck tag bit");
      if (!dir_lookup(addr[47:6], way, dir) || err_tag_word(addr, way) != good)
        yl2_ref_fail(-1, longint'(addr), "line lost its way after the stuck bit");
      check_inclusion("after a stuck tag bit");
    endtask

    // a merged load and store read a filled line that took an upset before the replay
    static task test_err_merge_ecc();
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 300, 100, 1'b0, 1'b0);
      for (int variant = 0; variant < 3; variant++) begin
        logic [47:0] addr;
        logic [ERR_WORD_BITS-1:0] good;
        int beat;
        int way;
        logic [DIR_BITS-1:0] dir;
        longint start;

        beat = variant == 1 ? 1 : 0;
        addr = err_address(1, 5 + variant, 0);
        start = cycle_count;
        push(0, CMD_LOAD, addr);
        run_cycles(3);
        push(1, CMD_STORE, {addr[47:6], 3'(4 * beat + 1), 3'd0});
        if (variant == 2) begin
          run_cycles(3);
          push_write(2, addr, 64'h0000_0000_0000_FF0F, 1'b1);
        end

        // the replayed ReadUnique snoops core 0, which holds the snoop until the upset is in
        snoop_ready_pct[0] = 0;
        err_wait_grant(0, addr, start, 2000);
        for (int count = 0; count < 64 && !dir_lookup(addr[47:6], way, dir); count++)
          @(posedge clk);
        run_cycles(8);
        good = err_data_word(addr, beat, 2);
        err_flip_data(addr, beat, 2, 9);
        snoop_ready_pct[0] = 100;
        wait_idle(20);

        if (!err_reads.exists(addr[47:6]) || err_reads[addr[47:6]] != 1)
          yl2_ref_fail(-1, longint'(addr), $sformatf(
                       "%0d memory reads for the merged misses, expected 1",
                       err_reads.exists(addr[47:6]) ? err_reads[addr[47:6]] : 0));
        err_expect_grant(1, addr, start, 2'b00, "merged ReadUnique after the upset");
        err_expect_event(ERR_DATA_CORRECTED, addr, start, 1'b0, "upset between fill and replay");
        if (variant < 2 && err_data_word(addr, beat, 2) != good)
          yl2_ref_fail(-1, longint'(addr), $sformatf(
                       "array word %h after the corrected read, expected %h",
                       err_data_word(addr, beat, 2), good));
        push(3, CMD_READ_UNCACHED, addr);
        wait_idle(20);
      end
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 20, 100, 1'b0, 1'b0);
    endtask

    // a dirty L2 line whose owner holds newer data is chosen as a victim under data traffic
    static task test_err_victim_newer();
      logic [47:0] addr;
      logic [511:0] newer;
      int set;
      int hot_sub;
      longint start;

      set = 5;
      hot_sub = set & 3;
      addr = err_address(0, set, 0);
      push(1, CMD_STORE, addr);
      push(1, CMD_EVICT, addr);
      wait_idle(20);
      push(0, CMD_STORE, {addr[47:6], 3'd1, 3'd0});
      wait_idle(20);
      newer = err_core0_line(addr[47:6]);
      check_dir(addr, 8'b0000_0001, 0, 1, "line before the victim choice");

      // hits on the same sub-bank from cores 5 to 7
      for (int other = hot_sub; other < 32 && other < SETS; other += 4) begin
        if (other == set) continue;
        for (int tag = 0; tag < 2; tag++) begin
          logic [47:0] hot;
          hot = err_address(0, other, 0);
          pool.push_back(hot[47:6]);
          push(7, CMD_LOAD, hot);
          push(7, CMD_EVICT, hot);
        end
      end
      wait_idle(20);
      for (int core = 5; core < CORES; core++) begin
        issue_pct[core] = 100;
        load_pct[core] = 0;
        store_pct[core] = 0;
        evict_pct[core] = 0;
        read_uncached_pct[core] = 100;
        write_uncached_pct[core] = 0;
        atomic_pct[core] = 0;
        random_on[core] = 1'b1;
      end

      // misses to the set from cores 2 to 4 until the line is written back
      start = cycle_count;
      for (int round = 0; round < 60 && !err_writes.exists(addr[47:6]); round++) begin
        for (int core = 2; core <= 4; core++) push(core, CMD_LOAD, err_address(0, set, 0));
        run_cycles(60);
      end
      run_cycles(200);
      random_all(1'b0);
      wait_idle(32);
      if (!err_writes.exists(addr[47:6])) begin
        yl2_ref_fail(-1, longint'(addr), "line never chosen as a victim");
        return;
      end
      if (yl2_ref_l1_state(0, longint'(addr[47:6])) != ST_I)
        yl2_ref_fail(0, longint'(addr), "victim written back while core 0 still holds it");

      for (int core = 0; core < CORES; core++) push(core, CMD_FLUSH, '0);
      wait_idle(32);
      begin
        int way;
        logic [DIR_BITS-1:0] dir;
        if (dir_lookup(addr[47:6], way, dir))
          yl2_ref_fail(-1, longint'(addr), "victim line is present again in the L2");
      end
      err_expect_memory(addr, 2'b00, newer, 8'hFF, "victim with newer data in core 0");
    endtask

  endclass

  `TB_TEST(err_axi_poison, error_tests::test_err_axi_poison())
  `TB_TEST(err_atomic_poison, error_tests::test_err_atomic_poison())
  `TB_TEST(err_data_single, error_tests::test_err_data_single())
  `TB_TEST(err_data_double, error_tests::test_err_data_double())
  `TB_TEST(err_tag_single, error_tests::test_err_tag_single())
  `TB_TEST(err_tag_stuck, error_tests::test_err_tag_stuck())
  `TB_TEST(err_merge_ecc, error_tests::test_err_merge_ecc())
  `TB_TEST(err_victim_newer, error_tests::test_err_victim_newer())
