  // registers
  localparam int PROTOCOL_CLASS_MAP = 'h010;
  localparam int PROTOCOL_WAY_MASK0 = 'h014;
  localparam int PROTOCOL_PREF_CTRL = 'h030;
  localparam int PROTOCOL_COUNTERS = 'h200;
  localparam int PROTOCOL_EV_SNOOP = 4;
  localparam int PROTOCOL_EV_PARK = 6;

  // port events
  localparam int PROTOCOL_REQ = 0;
  localparam int PROTOCOL_GNT = 1;
  localparam int PROTOCOL_SNP = 2;
  localparam int PROTOCOL_SRSP = 3;
  localparam int PROTOCOL_ACK = 4;
  localparam int PROTOCOL_AR = 5;
  localparam int PROTOCOL_R = 6;
  localparam int PROTOCOL_LOOKUP = 7;
  localparam int PROTOCOL_ALLOC = 8;
  localparam int PROTOCOL_RETIRE = 9;

  localparam int PROTOCOL_ANY = -1;
  localparam int PROTOCOL_LIMIT = 4000;
  localparam int PROTOCOL_SWEEP_FIRST = -8;
  localparam int PROTOCOL_SWEEP_LAST = 15;
  localparam int PROTOCOL_HELD_CORES = 4;
  localparam int PROTOCOL_HELD_MISSES = 8;
  localparam int PROTOCOL_VICTIM_WAY = 5;

  typedef struct {
    longint cycle;
    int kind;
    int agent;
    logic [41:0] line;
    int opcode;
    int state;
    bit has_data;
  } protocol_event_t;

  protocol_event_t protocol_events[$];
  bit protocol_watch = 1'b0;
  bit protocol_req_beat[CORES];
  logic [41:0] protocol_read_line[BANKS][32];
  longint protocol_next_tag = 70000;
  logic [41:0] protocol_held[$];

  function automatic void protocol_log(input int kind, input int agent, input logic [41:0] line,
                                       input int opcode, input int state, input bit has_data);
    protocol_event_t item;
    item.cycle = kind == PROTOCOL_LOOKUP ? cycle_count + 1 : cycle_count;
    item.kind = kind;
    item.agent = agent;
    item.line = line;
    item.opcode = opcode;
    item.state = state;
    item.has_data = has_data;
    protocol_events.push_back(item);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int core = 0; core < CORES; core++) protocol_req_beat[core] = 1'b0;
    end else if (protocol_watch) begin
      for (int core = 0; core < CORES; core++) begin
        if (core_req_valid[core] && core_req_ready[core]) begin
          if (!protocol_req_beat[core])
            protocol_log(PROTOCOL_REQ, core, core_req_addr[core*48+6+:42],
                         int'(core_req_opcode[core*4+:4]), 0, 1'b0);
          protocol_req_beat[core] = !core_req_last[core];
        end
        if (core_gnt_valid[core] && core_gnt_ready[core] && core_gnt_last[core])
          protocol_log(PROTOCOL_GNT, core, core_gnt_line[core*42+:42],
                       int'(core_gnt_opcode[core*4+:4]), int'(core_gnt_state[core*2+:2]),
                       core_gnt_has_data[core]);
        if (core_snp_valid[core] && core_snp_ready[core])
          protocol_log(PROTOCOL_SNP, core, core_snp_line[core*42+:42], int'(core_snp_opcode[core]),
                       0, 1'b0);
        if (core_srsp_valid[core] && core_srsp_ready[core] && core_srsp_last[core])
          protocol_log(PROTOCOL_SRSP, core, core_srsp_line[core*42+:42], 0,
                       int'(core_srsp_state[core]), core_srsp_has_data[core]);
        if (core_ack_valid[core] && core_ack_ready[core])
          protocol_log(PROTOCOL_ACK, core, core_ack_line[core*42+:42], 0, 0, 1'b0);
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (m_axi_arvalid[bank] && m_axi_arready[bank]) begin
          protocol_read_line[bank][m_axi_arid[bank*5+:5]] = m_axi_araddr[bank*48+6+:42];
          protocol_log(PROTOCOL_AR, bank, m_axi_araddr[bank*48+6+:42], 0, 0, 1'b0);
        end
        if (m_axi_rvalid[bank] && m_axi_rready[bank] && m_axi_rlast[bank])
          protocol_log(PROTOCOL_R, bank, protocol_read_line[bank][m_axi_rid[bank*5+:5]], 0, 0,
                       1'b0);
      end
    end
  end

  // tagpipe ports of every bank, each lookup logged at its T3 cycle
  bit [1:0] protocol_array_reads[BANKS];

  // The set index leaves T0 with an array read, so a read two cycles back marks a lookup in T2.
`define PROTOCOL_PIPE_WATCH(b) \
  always @(posedge clk) begin \
    if (!rst_n) begin \
      protocol_array_reads[b] = '0; \
    end else begin \
      if (protocol_watch && protocol_array_reads[b][1]) \
        protocol_log(PROTOCOL_LOOKUP, b, u_top.gen_bank[b].u_bank.u_tagpipe.tp_cam_line_t2, 0, 0, \
                     1'b0); \
      if (protocol_watch && u_top.gen_bank[b].u_bank.u_tagpipe.tp_alloc_valid_t3) \
        protocol_log(PROTOCOL_ALLOC, b, u_top.gen_bank[b].u_bank.u_tagpipe.tp_alloc_line_t3, \
                     int'(u_top.gen_bank[b].u_bank.u_tagpipe.tp_alloc_kind_t3), \
                     int'(u_top.gen_bank[b].u_bank.u_tagpipe.tp_alloc_way_t3), 1'b0); \
      if (protocol_watch && u_top.gen_bank[b].u_bank.u_tagpipe.ms_retire_valid) \
        protocol_log(PROTOCOL_RETIRE, b, '0, \
                     int'(u_top.gen_bank[b].u_bank.u_tagpipe.ms_retire_idx), 0, 1'b0); \
      protocol_array_reads[b] = {protocol_array_reads[b][0], \
                                 u_top.gen_bank[b].u_bank.u_tagpipe.tp_dir_ren_t0}; \
    end \
  end

  `PROTOCOL_PIPE_WATCH(0)
  `PROTOCOL_PIPE_WATCH(1)
  `PROTOCOL_PIPE_WATCH(2)
  `PROTOCOL_PIPE_WATCH(3)

`undef PROTOCOL_PIPE_WATCH

  class protocol_tests;

    // first event of a kind after a cycle, or -1
    static function automatic int protocol_find(input int kind, input int agent,
                                                input logic [41:0] line, input int opcode,
                                                input longint after);
      foreach (protocol_events[index]) begin
        if (protocol_events[index].cycle <= after) continue;
        if (protocol_events[index].kind != kind || protocol_events[index].agent != agent) continue;
        if (protocol_events[index].line != line) continue;
        if (opcode != PROTOCOL_ANY && protocol_events[index].opcode != opcode) continue;
        return index;
      end
      return -1;
    endfunction

    static function automatic longint protocol_when(input int kind, input int agent,
                                                    input logic [41:0] line, input int opcode,
                                                    input longint after);
      int index;
      index = protocol_find(kind, agent, line, opcode, after);
      return index < 0 ? -1 : protocol_events[index].cycle;
    endfunction

    static function automatic int protocol_count(input int kind, input int agent,
                                                 input longint after);
      int count;
      count = 0;
      foreach (protocol_events[index])
        if (protocol_events[index].cycle > after && protocol_events[index].kind == kind &&
            protocol_events[index].agent == agent)
          count++;
      return count;
    endfunction

    static task automatic protocol_wait(input int kind, input int agent, input logic [41:0] line,
                                        input int opcode, input longint after, output longint when);
      when = -1;
      for (int count = 0; count < PROTOCOL_LIMIT && when < 0; count++) begin
        @(posedge clk);
        when = protocol_when(kind, agent, line, opcode, after);
      end
    endtask

    static function automatic void protocol_fail(input logic [41:0] line, input string text);
      yl2_ref_fail(-1, longint'({line, 6'd0}), text);
    endfunction

    // registers through the APB agent
    static task automatic protocol_reg_write(input int offset, input logic [31:0] value);
      bit error;
      u_apb.write(12'(offset), value, error);
      if (error || u_apb.last_timeout)
        protocol_fail('0, $sformatf("APB write of %h to %03h failed", value, offset));
    endtask

    static task automatic protocol_counter(input int bank, input int event_index,
                                           output longint value);
      logic [31:0] low;
      logic [31:0] high;
      bit error;
      u_apb.read(12'(PROTOCOL_COUNTERS + 'h80 * bank + 8 * event_index), low, error);
      u_apb.read(12'(PROTOCOL_COUNTERS + 'h80 * bank + 8 * event_index + 4), high, error);
      value = longint'({high[15:0], low});
    endtask

    // an acknowledgement held by the L1 model until its due cycle
    static function automatic void protocol_ack_due(input int core, input longint due);
      case (core)
        0: gen_l1[0].u_l1.set_ack_due(due);
        1: gen_l1[1].u_l1.set_ack_due(due);
        2: gen_l1[2].u_l1.set_ack_due(due);
        3: gen_l1[3].u_l1.set_ack_due(due);
        4: gen_l1[4].u_l1.set_ack_due(due);
        5: gen_l1[5].u_l1.set_ack_due(due);
        6: gen_l1[6].u_l1.set_ack_due(due);
        default: gen_l1[7].u_l1.set_ack_due(due);
      endcase
    endfunction

    static function automatic logic [41:0] protocol_line(input int bank, input int set);
      protocol_next_tag++;
      return make_line(bank, set % SETS, protocol_next_tag, SET_BITS);
    endfunction

    // The prefetcher is switched off, because trained streams would add misses of their own.
    static task automatic protocol_begin();
      run_cycles(SETS + 16);
      protocol_reg_write(PROTOCOL_PREF_CTRL, 32'h0);
      protocol_events.delete();
      protocol_watch = 1'b1;
    endtask

    // snoop of the line to the core after its grant and acknowledgement, answered I without data,
    // and the other core's grant of E after that answer
    static function automatic void protocol_check_held_snoop(
        input int core, input int other, input logic [41:0] line, input longint after,
        input longint other_request, input string what);
      int index;
      longint granted;
      longint acked;
      longint snooped;
      longint answered;
      longint other_granted;
      index = protocol_find(PROTOCOL_GNT, core, line, int'(OPC_READ_SHARED), after);
      if (index < 0) begin
        protocol_fail(line, $sformatf("%s: core %0d was not granted its ReadShared", what, core));
        return;
      end
      granted = protocol_events[index].cycle;
      if (protocol_events[index].state != ST_E)
        protocol_fail(line, $sformatf("%s: core %0d granted state %0d, expected E", what, core,
                                      protocol_events[index].state));
      acked = protocol_when(PROTOCOL_ACK, core, line, PROTOCOL_ANY, granted - 1);
      index = protocol_find(PROTOCOL_SNP, core, line, PROTOCOL_ANY, after);
      if (index < 0) begin
        protocol_fail(line, $sformatf("%s: core %0d was never snooped", what, core));
        return;
      end
      snooped = protocol_events[index].cycle;
      if (protocol_events[index].opcode != 0)
        protocol_fail(line, $sformatf("%s: snoop to core %0d is not SnoopInvalidate", what, core));
      if (acked < 0 || snooped <= acked)
        protocol_fail(line, $sformatf(
                      "%s: snoop reached core %0d at cycle %0d, grant at %0d, acknowledgement at %0d",
                      what, core, snooped, granted, acked));
      index = protocol_find(PROTOCOL_SRSP, core, line, PROTOCOL_ANY, snooped - 1);
      if (index < 0) begin
        protocol_fail(line, $sformatf("%s: core %0d did not answer its snoop", what, core));
        return;
      end
      answered = protocol_events[index].cycle;
      if (protocol_events[index].state != 0 || protocol_events[index].has_data)
        protocol_fail(line, $sformatf("%s: core %0d answered state %0d data %0d, expected I from E",
                                      what, core, protocol_events[index].state,
                                      protocol_events[index].has_data));
      index = protocol_find(PROTOCOL_GNT, other, line, int'(OPC_READ_UNIQUE), other_request);
      if (index < 0) begin
        protocol_fail(line, $sformatf("%s: core %0d was not granted its ReadUnique", what, other));
        return;
      end
      other_granted = protocol_events[index].cycle;
      if (protocol_events[index].state != ST_E || !protocol_events[index].has_data)
        protocol_fail(line, $sformatf("%s: core %0d granted state %0d data %0d, expected E with data",
                                      what, other, protocol_events[index].state,
                                      protocol_events[index].has_data));
      if (other_granted <= answered)
        protocol_fail(line, $sformatf("%s: core %0d granted at cycle %0d, before the answer at %0d",
                                      what, other, other_granted, answered));
      $display("PROTOCOL %s: grant %0d, acknowledgement %0d, snoop %0d, answer %0d, other grant %0d",
               what, granted, acked, snooped, answered, other_granted);
    endfunction

    // the bank must have sent its snoop, which the cport then holds
    static task automatic protocol_wait_snoop_sent(input int bank, input longint baseline,
                                                   input logic [41:0] line, input string what);
      longint value;
      value = baseline;
      for (int count = 0; count < 100 && value <= baseline; count++) begin
        run_cycles(8);
        protocol_counter(bank, PROTOCOL_EV_SNOOP, value);
      end
      if (value <= baseline)
        protocol_fail(line, $sformatf("%s: bank %0d sent no snoop, so the held case was not reached",
                                      what, bank));
    endtask

    static task automatic test_ack_window_two_grants();
      protocol_begin();
      for (int bank = 0; bank < BANKS; bank++) begin
        logic [41:0] line;
        longint start;
        longint first_grant;
        longint evicted;
        longint waiting;
        longint acked;
        longint requested;
        longint snoops;
        string what;
        line = protocol_line(bank, 11 + 13 * bank);
        what = $sformatf("ack window, bank %0d", bank);
        start = cycle_count;

        // first grant, acknowledgement held back
        ack_delay_max[1] = 1_000_000;
        push(1, CMD_LOAD, {line, 6'd0});
        protocol_wait(PROTOCOL_GNT, 1, line, int'(OPC_READ_SHARED), start, first_grant);
        @(negedge clk);
        protocol_ack_due(1, 64'h7FFF_FFFF_FFFF_FFFF);
        ack_delay_max[1] = 0;

        push(1, CMD_EVICT, {line, 6'd0});
        protocol_wait(PROTOCOL_GNT, 1, line, int'(OPC_EVICT_CLEAN), first_grant, evicted);
        @(negedge clk);
        grant_hold[1] = 1'b1;
        run_cycles(2);

        // second grant waits in the grant buffer
        push(1, CMD_LOAD, {line, 6'd0});
        waiting = -1;
        for (int count = 0; count < PROTOCOL_LIMIT && waiting < 0; count++) begin
          @(negedge clk);
          if (core_gnt_valid[1] && !core_gnt_ready[1] && core_gnt_line[42+:42] == line)
            waiting = cycle_count;
        end
        run_cycles(10);
        if (first_grant < 0 || evicted < 0 || waiting < 0 ||
            protocol_when(PROTOCOL_ACK, 1, line, PROTOCOL_ANY, start) >= 0)
          protocol_fail(line, $sformatf(
                        "%s: set-up not reached (grant %0d, eviction %0d, second grant waiting %0d)",
                        what, first_grant, evicted, waiting));

        @(negedge clk);
        protocol_ack_due(1, 0);
        protocol_wait(PROTOCOL_ACK, 1, line, PROTOCOL_ANY, start, acked);

        protocol_counter(bank, PROTOCOL_EV_SNOOP, snoops);
        push(0, CMD_STORE, {line, 6'd0});
        protocol_wait(PROTOCOL_REQ, 0, line, int'(OPC_READ_UNIQUE), start, requested);
        protocol_wait_snoop_sent(bank, snoops, line, what);
        run_cycles(50);
        if (protocol_when(PROTOCOL_SNP, 1, line, PROTOCOL_ANY, start) >= 0)
          protocol_fail(line, $sformatf("%s: snoop delivered while the second grant waited", what));

        @(negedge clk);
        grant_hold[1] = 1'b0;
        wait_idle(20);
        protocol_check_held_snoop(1, 0, line, evicted, requested, what);
        check_dir({line, 6'd0}, 8'b0000_0001, 0, -1, what);
        check_inclusion(what);
      end
    endtask

    static task automatic test_window_buffered_grants();
      logic [41:0] lines[9];
      longint start;
      longint requested;
      longint snoops;
      protocol_begin();
      start = cycle_count;
      max_outstanding[0] = 16;
      @(negedge clk);
      grant_hold[0] = 1'b1;
      run_cycles(2);

      // Nine grants of E over three banks. A bank buffers two of its three at the core port and
      // keeps the third, so the snooped line is requested first in its bank.
      for (int index = 0; index < 9; index++) lines[index] = protocol_line(index / 3, 20 + 17 * index);
      push(0, CMD_LOAD, {lines[8], 6'd0});
      for (int index = 0; index < 8; index++) push(0, CMD_LOAD, {lines[index], 6'd0});
      for (int index = 0; index < 9; index++) begin
        longint filled;
        protocol_wait(PROTOCOL_R, index / 3, lines[index], PROTOCOL_ANY, start, filled);
        if (filled < 0) protocol_fail(lines[index], "buffered grants: line never read from memory");
      end
      run_cycles(100);
      if (protocol_count(PROTOCOL_GNT, 0, start) != 0)
        protocol_fail(lines[8], "buffered grants: core 0 took a grant while holding its channel");

      protocol_counter(2, PROTOCOL_EV_SNOOP, snoops);
      push(1, CMD_STORE, {lines[8], 6'd0});
      protocol_wait(PROTOCOL_REQ, 1, lines[8], int'(OPC_READ_UNIQUE), start, requested);
      protocol_wait_snoop_sent(2, snoops, lines[8], "buffered grants");
      run_cycles(50);
      if (protocol_when(PROTOCOL_SNP, 0, lines[8], PROTOCOL_ANY, start) >= 0)
        protocol_fail(lines[8], "buffered grants: snoop delivered ahead of the buffered grant");

      @(negedge clk);
      grant_hold[0] = 1'b0;
      wait_idle(20);
      for (int index = 0; index < 8; index++) begin
        int found;
        found = protocol_find(PROTOCOL_GNT, 0, lines[index], int'(OPC_READ_SHARED), start);
        if (found < 0 || protocol_events[found].state != ST_E)
          protocol_fail(lines[index], "buffered grants: line not granted E");
      end
      protocol_check_held_snoop(0, 1, lines[8], start, requested, "buffered grants");
      check_dir({lines[8], 6'd0}, 8'b0000_0010, 1, -1, "buffered grants");
      check_inclusion("buffered grants");
      max_outstanding[0] = 8;
    endtask

    // two misses to one set pushed in one cycle, which the bank looks up in consecutive cycles
    static task automatic test_same_set_same_cycle();
      protocol_begin();
      for (int variant = 0; variant < 2 * BANKS; variant++) begin
        int bank;
        int set;
        logic [41:0] first;
        logic [41:0] second;
        longint start;
        longint first_accept;
        longint second_accept;
        longint first_lookup;
        longint second_lookup;
        longint snooped;
        int first_way;
        int second_way;
        logic [DIR_BITS-1:0] dir;
        string what;
        bank = variant % BANKS;
        set = 7 * variant + 5;
        what = $sformatf("same set, bank %0d set %0d, %s", bank, set % SETS,
                         variant < BANKS ? "empty set" : "full set");

        // a full set of clean lines that no L1 holds
        if (variant >= BANKS) begin
          for (int way = 0; way < 16; way++) push(3, CMD_LOAD, {protocol_line(bank, set), 6'd0});
          push(3, CMD_FLUSH, '0);
          wait_idle(20);
        end

        first = protocol_line(bank, set);
        second = protocol_line(bank, set);
        start = cycle_count;
        @(negedge clk);
        push(0, CMD_LOAD, {first, 6'd0});
        push(1, CMD_LOAD, {second, 6'd0});
        run_cycles(2);
        wait_idle(20);

        first_accept = protocol_when(PROTOCOL_REQ, 0, first, int'(OPC_READ_SHARED), start);
        second_accept = protocol_when(PROTOCOL_REQ, 1, second, int'(OPC_READ_SHARED), start);
        first_lookup = protocol_when(PROTOCOL_LOOKUP, bank, first, PROTOCOL_ANY, start);
        second_lookup = protocol_when(PROTOCOL_LOOKUP, bank, second, PROTOCOL_ANY, start);
        if (first_accept < 0 || second_accept < 0 || first_lookup < 0 || second_lookup < 0 ||
            (second_lookup - first_lookup != 1 && first_lookup - second_lookup != 1))
          protocol_fail(first, $sformatf(
                        "%s: accepted at cycles %0d and %0d, looked up at %0d and %0d, not in consecutive cycles",
                        what, first_accept, second_accept, first_lookup, second_lookup));
        if (protocol_find(PROTOCOL_GNT, 0, first, int'(OPC_READ_SHARED), start) < 0 ||
            protocol_find(PROTOCOL_GNT, 1, second, int'(OPC_READ_SHARED), start) < 0)
          protocol_fail(first, $sformatf("%s: a request was not granted", what));
        check_dir({first, 6'd0}, 8'b0000_0001, 0, 0, what);
        check_dir({second, 6'd0}, 8'b0000_0010, 1, 0, what);
        if (dir_lookup(first, first_way, dir) && dir_lookup(second, second_way, dir) &&
            first_way == second_way)
          protocol_fail(first, $sformatf("%s: both lines in way %0d", what, first_way));

        push(2, CMD_STORE, {first, 6'd0});
        wait_idle(20);
        snooped = protocol_when(PROTOCOL_SNP, 0, first, 0, start);
        if (snooped < 0)
          protocol_fail(first, $sformatf("%s: ReadUnique of core 2 did not snoop core 0", what));
        if (protocol_when(PROTOCOL_SNP, 1, first, PROTOCOL_ANY, start) >= 0)
          protocol_fail(first, $sformatf("%s: core 1 snooped for a line it never held", what));
        check_dir({first, 6'd0}, 8'b0000_0100, 2, -1, what);
        check_inclusion(what);
        $display("PROTOCOL %s: accepted at %0d and %0d, T3 at %0d and %0d, allocated at %0d and %0d, ways %0d and %0d",
                 what, first_accept, second_accept, first_lookup, second_lookup,
                 protocol_when(PROTOCOL_ALLOC, bank, first, PROTOCOL_ANY, start),
                 protocol_when(PROTOCOL_ALLOC, bank, second, PROTOCOL_ANY, start), first_way,
                 second_way);
      end
    endtask
    // Reads of bank 0 are answered only when released. Setting the due cycle of the oldest read
    // lets exactly that fill through, so its retirement is the only wake event of the bank.
    static function automatic void protocol_release_reads(input bit every);
      if (every) begin
        foreach (gen_mem[0].u_mem.read_queue[index]) gen_mem[0].u_mem.read_queue[index].due = 0;
      end else if (gen_mem[0].u_mem.read_queue.size() > 0) begin
        gen_mem[0].u_mem.read_queue[0].due = 0;
      end
    endfunction

    // held lines of bank 0 that never reached memory
    static task automatic protocol_report_held(input longint start);
      longint parks;
      protocol_counter(0, PROTOCOL_EV_PARK, parks);
      $display("PROTOCOL bank 0: entries in use %0d, free count %0d, %0d allocations, %0d parks",
               u_top.gen_bank[0].u_bank.bk_mshr_busy,
               u_top.gen_bank[0].u_bank.u_tagpipe.ms_free_count,
               protocol_count(PROTOCOL_ALLOC, 0, start), parks);
      foreach (protocol_held[index]) begin
        int lookups;
        if (protocol_find(PROTOCOL_AR, 0, protocol_held[index], PROTOCOL_ANY, start) >= 0) continue;
        lookups = 0;
        foreach (protocol_events[event_index])
          if (protocol_events[event_index].kind == PROTOCOL_LOOKUP &&
              protocol_events[event_index].line == protocol_held[index] &&
              protocol_events[event_index].cycle > start)
            lookups++;
        $display("PROTOCOL line %h of core %0d: accepted at %0d, %0d lookups, first at %0d, allocated at %0d",
                 protocol_held[index], 1 + index / PROTOCOL_HELD_MISSES,
                 protocol_when(PROTOCOL_REQ, 1 + index / PROTOCOL_HELD_MISSES,
                               protocol_held[index], PROTOCOL_ANY, start), lookups,
                 protocol_when(PROTOCOL_LOOKUP, 0, protocol_held[index], PROTOCOL_ANY, start),
                 protocol_when(PROTOCOL_ALLOC, 0, protocol_held[index], PROTOCOL_ANY, start));
      end
    endtask

    // reads of bank 0 seen since the start, once they stop growing
    static task automatic protocol_wait_reads(input longint start, input int expected,
                                              output int reads);
      reads = 0;
      for (int count = 0; count < PROTOCOL_LIMIT && reads < expected; count++) begin
        @(posedge clk);
        reads = protocol_count(PROTOCOL_AR, 0, start);
      end
      run_cycles(30);
      reads = protocol_count(PROTOCOL_AR, 0, start);
    endtask

    // Misses to absent lines of bank 0 from cores 1 to 4, held by the memory. When spaced, the
    // last one is pushed only after the others have read memory, because a miss looked up right
    // behind an allocation can park with one entry still free.
    static task automatic protocol_fill_entries(input bit spaced, input longint start,
                                                output int reads);
      memory_knobs(0, 1_000_000, 100, 1'b0, 1'b0);
      protocol_held.delete();
      for (int index = 0; index < PROTOCOL_HELD_CORES * PROTOCOL_HELD_MISSES; index++)
        protocol_held.push_back(protocol_line(0, 5 * index));
      foreach (protocol_held[index]) begin
        if (spaced && index == protocol_held.size() - 1)
          protocol_wait_reads(start, protocol_held.size() - 1, reads);
        push(1 + index / PROTOCOL_HELD_MISSES, CMD_LOAD, {protocol_held[index], 6'd0});
      end
      protocol_wait_reads(start, protocol_held.size(), reads);
      if (reads != protocol_held.size()) protocol_report_held(start);
    endtask

    static task automatic test_lost_wake_sweep();
      longint earliest;
      longint latest;
      int reached;
      protocol_begin();
      earliest = 64'h7FFF_FFFF_FFFF_FFFF;
      latest = -earliest;
      reached = 0;
      for (int offset = PROTOCOL_SWEEP_FIRST; offset <= PROTOCOL_SWEEP_LAST; offset++) begin
        logic [41:0] probe;
        longint start;
        longint released;
        longint retired;
        longint probe_accept;
        longint probe_lookup;
        longint probe_read;
        longint probe_grant;
        int reads;
        int fills;
        string what;
        what = $sformatf("lost wake, offset %0d", offset);
        start = cycle_count;

        // every entry of bank 0 waits for memory
        protocol_fill_entries(1'b1, start, reads);
        if (reads != 32)
          protocol_fail('0, $sformatf("%s: %0d reads outstanding, expected 32", what, reads));

        // The memory answers out of order from here, so the probe's own read passes the held ones.
        memory_knobs(0, 20, 100, 1'b1, 1'b0);

        // one fill released, the probe swept across its retirement
        probe = protocol_line(0, 241 + offset - PROTOCOL_SWEEP_FIRST);
        released = -1;
        probe_grant = -1;
        for (int step = 0; step < 600 && probe_grant < 0; step++) begin
          @(negedge clk);
          if (step == 8 + offset) push(0, CMD_LOAD, {probe, 6'd0});
          if (step == 8) begin
            protocol_release_reads(1'b0);
            released = cycle_count;
          end
          probe_grant = protocol_when(PROTOCOL_GNT, 0, probe, int'(OPC_READ_SHARED), start);
        end
        probe_accept = protocol_when(PROTOCOL_REQ, 0, probe, int'(OPC_READ_SHARED), start);
        probe_lookup = protocol_when(PROTOCOL_LOOKUP, 0, probe, PROTOCOL_ANY, start);
        probe_read = protocol_when(PROTOCOL_AR, 0, probe, PROTOCOL_ANY, start);
        retired = protocol_when(PROTOCOL_RETIRE, 0, '0, PROTOCOL_ANY, released - 1);
        fills = protocol_count(PROTOCOL_R, 0, start);
        if (probe_grant < 0)
          protocol_fail(probe, $sformatf(
                        "%s: ReadShared accepted at cycle %0d not granted after the release at %0d",
                        what, probe_accept, released));
        else if (fills != 2)
          protocol_fail(probe, $sformatf("%s: %0d fills before the probe's grant, expected 2", what,
                                         fills));
        else begin
          if (probe_accept - released < earliest) earliest = probe_accept - released;
          if (probe_accept - released > latest) latest = probe_accept - released;
          if (retired >= 0 && probe_lookup >= 0 &&
              (retired == probe_lookup || retired == probe_lookup - 1))
            reached++;
          $display("PROTOCOL %s: probe accepted %0d cycles after the release, T3 at %0d, entry retired at %0d, read at %0d, granted at %0d",
                   what, probe_accept - released, probe_lookup - released, retired - released,
                   probe_read - released, probe_grant - released);
        end

        @(negedge clk);
        protocol_release_reads(1'b1);
        wait_idle(20);
        for (int core = 0; core <= PROTOCOL_HELD_CORES; core++) push(core, CMD_FLUSH, '0);
        wait_idle(20);
      end
      $display("PROTOCOL lost wake: probes accepted from %0d to %0d cycles after the release, %0d with the retirement in their T2 or T3",
               earliest, latest, reached);
      if (earliest > -4 || latest < 12)
        protocol_fail('0, $sformatf(
                      "lost wake: probes from %0d to %0d cycles around the release, window not covered",
                      earliest, latest));
      if (reached == 0)
        protocol_fail('0, "lost wake: no probe was in T2 or T3 when the entry retired");

      // 32 misses looked up back to back take all 32 entries
      begin
        longint start;
        int reads;
        start = cycle_count;
        protocol_fill_entries(1'b0, start, reads);
        if (reads != 32)
          protocol_fail('0, $sformatf("back to back: %0d reads outstanding, expected 32", reads));
        @(negedge clk);
        memory_knobs(0, 20, 100, 1'b0, 1'b0);
        protocol_release_reads(1'b1);
        wait_idle(20);
        for (int core = 0; core <= PROTOCOL_HELD_CORES; core++) push(core, CMD_FLUSH, '0);
        wait_idle(20);
      end
    endtask

    // V sits in the only way of its set that core 0's class may use, and is looked up behind A.
    // Pushed in one cycle (skew 0), the two requests are still looked up in consecutive cycles,
    // in an order the bank picks, so the outcome is checked for the order seen.
    static task automatic test_victim_line_behind();
      protocol_begin();
      protocol_reg_write(PROTOCOL_CLASS_MAP, 32'h0000_0005);
      protocol_reg_write(PROTOCOL_WAY_MASK0 + 4, 32'(1 << PROTOCOL_VICTIM_WAY));
      for (int variant = 0; variant < 3 * BANKS; variant++) begin
        int bank;
        int skew;
        logic [41:0] victim;
        logic [41:0] incoming;
        longint start;
        longint incoming_accept;
        longint victim_accept;
        longint incoming_lookup;
        longint victim_lookup;
        longint incoming_grant;
        longint victim_grant;
        longint victim_read;
        int index;
        int way;
        logic [DIR_BITS-1:0] dir;
        string what;
        bank = variant % BANKS;
        skew = (variant / BANKS + 1) % 3;
        victim = protocol_line(bank, 30 + 9 * variant);
        incoming = protocol_line(bank, 30 + 9 * variant);
        what = $sformatf("victim behind, bank %0d, skew %0d", bank, skew);

        // V in the masked way, held in S by core 1 alone
        push(1, CMD_LOAD, {victim, 6'd0});
        wait_idle(20);
        push(3, CMD_LOAD, {victim, 6'd0});
        wait_idle(20);
        push(3, CMD_EVICT, {victim, 6'd0});
        wait_idle(20);
        if (!dir_lookup(victim, way, dir) || way != PROTOCOL_VICTIM_WAY || dir[10:3] != 8'b10 ||
            dir[14])
          protocol_fail(victim, $sformatf("%s: set-up not reached (way %0d, dir %h)", what, way,
                                          dir));

        start = cycle_count;
        @(negedge clk);
        push(0, CMD_LOAD, {incoming, 6'd0});
        repeat (skew) @(negedge clk);
        push(2, CMD_STORE, {victim, 6'd0});
        run_cycles(2);
        wait_idle(20);

        incoming_accept = protocol_when(PROTOCOL_REQ, 0, incoming, int'(OPC_READ_SHARED), start);
        victim_accept = protocol_when(PROTOCOL_REQ, 2, victim, int'(OPC_READ_UNIQUE), start);
        incoming_lookup = protocol_when(PROTOCOL_LOOKUP, bank, incoming, PROTOCOL_ANY, start);
        victim_lookup = protocol_when(PROTOCOL_LOOKUP, bank, victim, PROTOCOL_ANY, start);
        if (incoming_accept < 0 || victim_accept < 0 || incoming_lookup < 0 ||
            victim_lookup < 0 ||
            (skew > 0 && (victim_accept - incoming_accept != longint'(skew) ||
                          victim_lookup - incoming_lookup != longint'(skew))) ||
            (skew == 0 && victim_lookup - incoming_lookup != 1 &&
             incoming_lookup - victim_lookup != 1))
          protocol_fail(victim, $sformatf(
                        "%s: accepted at cycles %0d and %0d, looked up at %0d and %0d", what,
                        incoming_accept, victim_accept, incoming_lookup, victim_lookup));
        incoming_grant = protocol_when(PROTOCOL_GNT, 0, incoming, int'(OPC_READ_SHARED), start);
        index = protocol_find(PROTOCOL_GNT, 2, victim, int'(OPC_READ_UNIQUE), start);
        victim_grant = index < 0 ? -1 : protocol_events[index].cycle;
        if (incoming_grant < 0 || index < 0)
          protocol_fail(victim, $sformatf("%s: a request was not granted", what));
        else if (protocol_events[index].state != ST_E || !protocol_events[index].has_data)
          protocol_fail(victim, $sformatf("%s: ReadUnique granted state %0d data %0d", what,
                                          protocol_events[index].state,
                                          protocol_events[index].has_data));
        if (protocol_when(PROTOCOL_SNP, 1, victim, 0, start) < 0)
          protocol_fail(victim, $sformatf("%s: core 1 was not invalidated", what));
        if (!dir_lookup(incoming, way, dir) || way != PROTOCOL_VICTIM_WAY)
          protocol_fail(incoming, $sformatf("%s: new line not in way %0d", what,
                                            PROTOCOL_VICTIM_WAY));

        // behind A, V waits for A's entry, misses and is read again
        if (victim_lookup > incoming_lookup) begin
          victim_read = protocol_when(PROTOCOL_AR, bank, victim, PROTOCOL_ANY, start);
          if (victim_grant <= incoming_grant)
            protocol_fail(victim, $sformatf("%s: V granted at cycle %0d, before A at %0d", what,
                                            victim_grant, incoming_grant));
          if (victim_read < 0 || victim_read >= victim_grant)
            protocol_fail(victim, $sformatf("%s: V not read from memory before its grant", what));
          check_dir({victim, 6'd0}, 8'b0000_0100, 2, -1, what);
          if (dir_lookup(victim, way, dir) && way == PROTOCOL_VICTIM_WAY)
            protocol_fail(victim, $sformatf("%s: V back in way %0d", what, way));
        end

        // ahead of A, V is served in its way, and A then takes the way from core 2
        if (victim_lookup < incoming_lookup) begin
          if (incoming_grant <= victim_grant)
            protocol_fail(incoming, $sformatf("%s: A granted at cycle %0d, before V at %0d", what,
                                              incoming_grant, victim_grant));
          if (protocol_when(PROTOCOL_SNP, 2, victim, 0, victim_grant) < 0)
            protocol_fail(victim, $sformatf("%s: core 2 kept V after A took its way", what));
          if (dir_lookup(victim, way, dir))
            protocol_fail(victim, $sformatf("%s: V still in way %0d", what, way));
        end
        check_inclusion(what);
        $display("PROTOCOL %s: T3 of A at %0d, of V at %0d, A granted at %0d, V granted at %0d",
                 what, incoming_lookup, victim_lookup, incoming_grant, victim_grant);
      end
      protocol_reg_write(PROTOCOL_CLASS_MAP, 32'h0);
      protocol_reg_write(PROTOCOL_WAY_MASK0 + 4, 32'h0);
    endtask
  endclass

  `TB_TEST(ack_window_two_grants, protocol_tests::test_ack_window_two_grants())
  `TB_TEST(window_buffered_grants, protocol_tests::test_window_buffered_grants())
  `TB_TEST(same_set_same_cycle, protocol_tests::test_same_set_same_cycle())
  `TB_TEST(lost_wake_sweep, protocol_tests::test_lost_wake_sweep())
  `TB_TEST(victim_line_behind, protocol_tests::test_victim_line_behind())
