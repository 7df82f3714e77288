  localparam int WB_WRITES_MAX = 16;
  localparam int WB_WAIT_LIMIT = 20_000;

  longint wb_next_tag = 80000;

  // memory writes and grants seen at the ports
  int wb_outstanding[BANKS];
  int wb_outstanding_peak[BANKS];
  logic [41:0] wb_id_lines[BANKS*32][$];
  longint wb_aw_cycle[logic [41:0]];
  longint wb_b_cycle[logic [41:0]];
  logic [1:0] wb_b_resp[logic [41:0]];
  longint wb_aw_total[BANKS];
  longint wb_grant_total[BANKS];

  // L1 evictions from the request handshake to the grant
  longint wb_evict_accepted[logic [44:0]];
  longint wb_evict_wait_peak;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) wb_outstanding[bank] = 0;
      foreach (wb_id_lines[index]) wb_id_lines[index].delete();
      wb_evict_accepted.delete();
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        logic [41:0] line;
        int id;
        if (m_axi_awvalid[bank] && m_axi_awready[bank]) begin
          line = m_axi_awaddr[bank*48+6+:42];
          id = int'(m_axi_awid[bank*5+:5]);
          wb_id_lines[bank*32+id].push_back(line);
          wb_aw_cycle[line] = cycle_count;
          wb_aw_total[bank]++;
          wb_outstanding[bank]++;
          if (wb_outstanding[bank] > wb_outstanding_peak[bank])
            wb_outstanding_peak[bank] = wb_outstanding[bank];
          if (wb_outstanding[bank] > WB_WRITES_MAX)
            yl2_ref_fail(-1, longint'({line, 6'd0}), $sformatf(
                         "bank %0d has %0d writes outstanding at the memory port, at most %0d",
                         bank, wb_outstanding[bank], WB_WRITES_MAX));
        end
        if (m_axi_bvalid[bank] && m_axi_bready[bank]) begin
          id = int'(m_axi_bid[bank*5+:5]);
          if (wb_id_lines[bank*32+id].size() == 0) begin
            yl2_ref_fail(-1, 0, $sformatf("bank %0d: B of ID %0d with no write outstanding", bank,
                                          id));
          end else begin
            line = wb_id_lines[bank*32+id].pop_front();
            wb_b_cycle[line] = cycle_count;
            wb_b_resp[line] = m_axi_bresp[bank*2+:2];
            wb_outstanding[bank]--;
          end
        end
      end

      for (int core = 0; core < CORES; core++) begin
        logic [3:0] opcode;
        logic [41:0] line;
        if (core_req_valid[core] && core_req_ready[core] && core_req_last[core]) begin
          opcode = core_req_opcode[core*4+:4];
          line = core_req_addr[core*48+6+:42];
          if (opcode == OPC_EVICT_CLEAN || opcode == OPC_EVICT_DIRTY)
            wb_evict_accepted[{3'(core), line}] = cycle_count;
        end
        if (core_gnt_valid[core] && core_gnt_ready[core] && core_gnt_last[core]) begin
          logic [44:0] key;
          line = core_gnt_line[core*42+:42];
          opcode = core_gnt_opcode[core*4+:4];
          key = {3'(core), line};
          wb_grant_total[int'(line[1:0])]++;
          if ((opcode == OPC_EVICT_CLEAN || opcode == OPC_EVICT_DIRTY) &&
              wb_evict_accepted.exists(key)) begin
            if (cycle_count - wb_evict_accepted[key] > wb_evict_wait_peak)
              wb_evict_wait_peak = cycle_count - wb_evict_accepted[key];
            wb_evict_accepted.delete(key);
          end
        end
      end
    end
  end

  // the forwarded beats of one line leaving the memory port of bank 1 for the fill path, and the
  // release of that line's held B when its first beat leaves
  bit wb_watch_on = 1'b0;
  logic [41:0] wb_watch_line;
  logic [511:0] wb_watch_data;
  longint wb_watch_beat[2];

  always @(posedge clk) begin
    if (rst_n && wb_watch_on && u_top.gen_bank[1].u_bank.u_mem.mm_fill_valid) begin
      int beat;
      beat = int'(u_top.gen_bank[1].u_bank.u_mem.mm_fill_beat);
      if (wb_watch_beat[beat] < 0 &&
          u_top.gen_bank[1].u_bank.u_mem.mm_fill_data == wb_watch_data[256*beat+:256]) begin
        wb_watch_beat[beat] = cycle_count;
        if (beat == 0) gen_mem[1].u_mem.hold_line(wb_watch_line, 1'b0);
      end
    end
  end

  class wb_tests;

    // memory controls of one bank

    static function void mem_hold_line(input int bank, input logic [41:0] line, input bit hold);
      case (bank)
        0: gen_mem[0].u_mem.hold_line(line, hold);
        1: gen_mem[1].u_mem.hold_line(line, hold);
        2: gen_mem[2].u_mem.hold_line(line, hold);
        default: gen_mem[3].u_mem.hold_line(line, hold);
      endcase
    endfunction

    static function void mem_error_line(input int bank, input logic [41:0] line, input bit error);
      case (bank)
        0: gen_mem[0].u_mem.error_line(line, error);
        1: gen_mem[1].u_mem.error_line(line, error);
        2: gen_mem[2].u_mem.error_line(line, error);
        default: gen_mem[3].u_mem.error_line(line, error);
      endcase
    endfunction

    static function void mem_commit_at_b(input int bank, input bit on);
      case (bank)
        0: gen_mem[0].u_mem.commit_at_b = on;
        1: gen_mem[1].u_mem.commit_at_b = on;
        2: gen_mem[2].u_mem.commit_at_b = on;
        default: gen_mem[3].u_mem.commit_at_b = on;
      endcase
    endfunction

    static function bit mem_waiting_b(input int bank, input logic [41:0] line);
      case (bank)
        0: return gen_mem[0].u_mem.write_waiting_b(line);
        1: return gen_mem[1].u_mem.write_waiting_b(line);
        2: return gen_mem[2].u_mem.write_waiting_b(line);
        default: return gen_mem[3].u_mem.write_waiting_b(line);
      endcase
    endfunction

    static function logic [511:0] mem_waiting_data(input int bank, input logic [41:0] line);
      case (bank)
        0: return gen_mem[0].u_mem.waiting_write_data(line);
        1: return gen_mem[1].u_mem.waiting_write_data(line);
        2: return gen_mem[2].u_mem.waiting_write_data(line);
        default: return gen_mem[3].u_mem.waiting_write_data(line);
      endcase
    endfunction

    static function longint mem_answered(input int bank);
      case (bank)
        0: return gen_mem[0].u_mem.writes_answered;
        1: return gen_mem[1].u_mem.writes_answered;
        2: return gen_mem[2].u_mem.writes_answered;
        default: return gen_mem[3].u_mem.writes_answered;
      endcase
    endfunction

    static function void fail(input logic [47:0] addr, input string text);
      yl2_ref_fail(-1, longint'(addr), text);
    endfunction

    static function bit aw_since(input logic [41:0] line, input longint since);
      return wb_aw_cycle.exists(line) && wb_aw_cycle[line] >= since;
    endfunction

    static function bit b_since(input logic [41:0] line, input longint since);
      return wb_b_cycle.exists(line) && wb_b_cycle[line] >= since;
    endfunction

    // The memory may hold B responses here, so wait_idle, which needs idle memory, is not used.
    static task wait_cores(input int quiet, input int limit, output bit done);
      int calm;
      calm = 0;
      done = 1'b0;
      repeat (3) @(posedge clk);
      for (int count = 0; count < limit; count++) begin
        if (core_busy == '0 && core_req_valid == '0 && core_gnt_valid == '0 &&
            core_snp_valid == '0 && core_srsp_valid == '0 && core_ack_valid == '0)
          calm++;
        else calm = 0;
        if (calm >= quiet) begin
          done = 1'b1;
          return;
        end
        @(posedge clk);
      end
    endtask

    static task settle(input string what);
      bit done;
      wait_cores(16, WB_WAIT_LIMIT, done);
      if (!done) begin
        fail(0, $sformatf("%s: cores still busy after %0d cycles", what, WB_WAIT_LIMIT));
        dump_pending();
      end
    endtask

    static function logic [47:0] fresh(input int bank, input int set, input int word);
      wb_next_tag++;
      return address(bank, set % SETS, wb_next_tag, word);
    endfunction

    // dirty in the L2 alone, or Modified in the L1 of core 1
    static task make_dirty(input logic [47:0] addr, input bit in_l1);
      push(1, CMD_STORE, addr);
      if (!in_l1) push(1, CMD_EVICT, addr);
      settle("dirty line set-up");
    endtask

    // new lines in the set until the line has been written to memory, and with wait_b until that
    // write has taken its W beats and waits for its B
    static task push_out(input logic [47:0] addr, input bit wait_b, output bit written);
      int bank;
      int set;
      longint since;
      bank = int'(addr[7:6]);
      set = int'((addr >> 8) & 48'(SETS - 1));
      since = cycle_count;
      written = 1'b0;
      for (int count = 0; count < 64 && !aw_since(addr[47:6], since); count++) begin
        push(2 + count % 6, CMD_LOAD, fresh(bank, set, count % 8));
        if (count >= 15) settle("lines pushed into one set");
      end
      if (!aw_since(addr[47:6], since)) begin
        fail(addr, "dirty line not written to memory after 64 new lines in its set");
        return;
      end
      if (wait_b) begin
        for (int count = 0; count < 2000 && !mem_waiting_b(bank, addr[47:6]); count++)
          @(posedge clk);
        if (!mem_waiting_b(bank, addr[47:6])) begin
          fail(addr, "write of the victim did not complete its W beats within 2000 cycles");
          return;
        end
      end
      written = 1'b1;
    endtask

    // a dirty victim whose B is held is read by other cores, changed and read again
    static task test_wb_forward_b_held();
      for (int round = 0; round < 8; round++) begin
        logic [47:0] addr;
        logic [41:0] line;
        logic [511:0] memory_data;
        logic [1:0] memory_poison;
        int bank;
        bit in_l1;
        bit written;
        bit done;
        longint since;

        bank = round % BANKS;
        in_l1 = round >= 4;
        addr = fresh(bank, 11 + 37 * round, round);
        line = addr[47:6];
        mem_commit_at_b(bank, 1'b1);
        make_dirty(addr, in_l1);
        mem_hold_line(bank, line, 1'b1);
        push_out(addr, 1'b1, written);
        if (!written) begin
          mem_hold_line(bank, line, 1'b0);
          continue;
        end

        // memory's copy must be older than the write it holds
        memory_line(line, memory_data, memory_poison);
        if (memory_data == mem_waiting_data(bank, line))
          fail(addr, "set-up: memory already holds the data of the write whose B is held");
        $display("WB round %0d bank %0d line %h: written at cycle %0d, B held", round, bank,
                 {line, 6'd0}, wb_aw_cycle[line]);

        // reads while the B is held, from the writeback entry
        since = cycle_count;
        push(3, CMD_LOAD, addr);
        push(4, CMD_READ_UNCACHED, {line, 6'd32});
        settle("reads of a line whose write waits for its B");
        if (yl2_ref_l1_state(3, longint'(line)) == ST_I)
          yl2_ref_fail(3, longint'(addr), "load of a line whose write waits for its B not granted");
        if (b_since(line, since))
          fail(addr, "B of a held write was taken while it was held");

        // a newer value and a second eviction of the line while the first write is open
        push(5, CMD_STORE, {line, 3'(7 - round % 8), 3'd0});
        push(5, CMD_EVICT, addr);
        settle("store to a line whose write waits for its B");
        for (int count = 0; count < 20; count++)
          push(2 + count % 6, CMD_LOAD, fresh(bank, 11 + 37 * round, count % 8));
        settle("second eviction of a line whose write waits for its B");
        push(6, CMD_LOAD, {line, 3'(7 - round % 8), 3'd0});
        push(7, CMD_READ_UNCACHED, addr);
        settle("reads of the newer value while the older write waits for its B");
        if (yl2_ref_l1_state(6, longint'(line)) == ST_I)
          yl2_ref_fail(6, longint'(addr), "load of the newer value not granted");

        // the B is released and memory ends with the latest value
        since = cycle_count;
        mem_hold_line(bank, line, 1'b0);
        wait_idle(32);
        if (!b_since(line, since)) fail(addr, "no B for the write after its release");
        push(6, CMD_EVICT, addr);
        push(2, CMD_LOAD, addr);
        wait_idle(32);
      end
      for (int bank = 0; bank < BANKS; bank++) mem_commit_at_b(bank, 1'b0);
    endtask

    // Memory holds garbage for a line whose writeback was answered with an error, so the line is
    // not read again until a core has written all of it.
    static task define_again(input logic [47:0] addr, input int core);
      push_write(core, addr, '1, 1'b1);
      wait_idle(32);
      push((core + 1) % CORES, CMD_LOAD, addr);
      push((core + 2) % CORES, CMD_READ_UNCACHED, {addr[47:6], 6'd32});
      wait_idle(32);
    endtask

    // a writeback answered with SLVERR is logged and the bank goes on
    static task test_wb_b_error();
      logic [47:0] first;
      logic [47:0] second;
      logic [47:0] third;
      bit written;
      longint since;

      csr_tests::csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_MEM_WRITE);
      csr_tests::csr_expect("ERR_LOG", 32'h0, 32'h3, "before any write error");

      // the error B comes after reads of the line from its writeback entry
      first = fresh(1, 23, 3);
      mem_commit_at_b(1, 1'b1);
      mem_error_line(1, first[47:6], 1'b1);
      mem_hold_line(1, first[47:6], 1'b1);
      make_dirty(first, 1'b0);
      push_out(first, 1'b1, written);
      if (written) begin
        push(3, CMD_LOAD, first);
        settle("read of a line whose write waits for an error B");
        csr_tests::csr_expect("ERR_LOG", 32'h0, 32'h1, "write error not yet answered");
        since = cycle_count;
        mem_hold_line(1, first[47:6], 1'b0);
        wait_idle(32);
        if (!b_since(first[47:6], since) || wb_b_resp[first[47:6]] != 2'b10)
          fail(first, "SLVERR B of the writeback not seen");
        csr_tests::csr_expect_log(CSR_LOG_WRITE_RESPONSE, 1, 0, 0, first, 1'b1, -1, 0,
                                  "writeback answered with SLVERR");
        csr_tests::csr_expect("IRQ_STATUS", 32'h1 << CSR_IRQ_MEM_WRITE, 32'h7F,
                              "writeback answered with SLVERR");
        csr_tests::csr_check_irq("writeback answered with SLVERR");
      end
      mem_hold_line(1, first[47:6], 1'b0);
      define_again(first, 4);

      // a second error keeps the first in the log and sets overflow
      second = fresh(1, 29, 5);
      mem_error_line(1, second[47:6], 1'b1);
      make_dirty(second, 1'b1);
      push_out(second, 1'b0, written);
      wait_idle(32);
      csr_tests::csr_expect_log(CSR_LOG_WRITE_RESPONSE, 1, 0, 0, first, 1'b1, -1, 1,
                                "second writeback answered with SLVERR");
      csr_tests::csr_expect("IRQ_STATUS", (32'h1 << CSR_IRQ_MEM_WRITE) |
                            (32'h1 << CSR_IRQ_OVERFLOW), 32'h7F, "second write error");
      define_again(second, 6);

      // after the clear the bank writes back normally
      csr_tests::csr_write("ERR_LOG", 32'h1);
      csr_tests::csr_clear_status(32'h7F);
      csr_tests::csr_check_irq("write errors cleared");
      third = fresh(1, 31, 1);
      make_dirty(third, 1'b0);
      since = cycle_count;
      push_out(third, 1'b0, written);
      wait_idle(32);
      if (written && (!b_since(third[47:6], since) || wb_b_resp[third[47:6]] != 2'b00))
        fail(third, "writeback after the errors not answered OKAY");
      csr_tests::csr_expect("ERR_LOG", 32'h0, 32'h3, "writeback after the errors");
      csr_tests::csr_expect("IRQ_STATUS", 32'h0, 32'h7F, "writeback after the errors");
      push(7, CMD_LOAD, third);
      wait_idle(32);

      mem_error_line(1, first[47:6], 1'b0);
      mem_error_line(1, second[47:6], 1'b0);
      mem_commit_at_b(1, 1'b0);
      csr_tests::csr_write("IRQ_ENABLE", 32'h0);
    endtask

    // stores by cores 0 to 5 to lines never used before, in three sets of bank 0, so that every
    // dirty victim is a different line and no write has to wait for an older write of its line
    static function void stream_stores(input int per_core);
      for (int index = 0; index < per_core; index++)
        for (int core = 0; core < 6; core++)
          push(core, CMD_STORE, fresh(0, 40 + 5 * ((index + core) % 3), core));
    endfunction

    // bank 0 holds every B while dirty victims keep coming
    static task slots_full_phase(input int hold_cycles, input bit stream, input string what);
      longint start;
      longint release_cycle;
      longint grants_before[BANKS];
      longint answered;
      longint writes_before;
      int stuck;

      for (int bank = 0; bank < BANKS; bank++) grants_before[bank] = wb_grant_total[bank];
      wb_outstanding_peak[0] = 0;
      wb_evict_wait_peak = 0;
      start = cycle_count;
      memory_hold_b(0, 1'b1);
      if (stream) stream_stores(24);
      run_cycles(hold_cycles);

      // evictions sink whatever the write channel does
      release_cycle = cycle_count;
      stuck = 0;
      foreach (wb_evict_accepted[key])
        if (wb_evict_accepted[key] < release_cycle - 2000) begin
          stuck++;
          if (stuck <= 4)
            yl2_ref_fail(int'(key[44:42]), longint'({key[41:0], 6'd0}), $sformatf(
                         "%s: eviction accepted at cycle %0d not granted by cycle %0d", what,
                         wb_evict_accepted[key], release_cycle));
        end
      $display("WB %s: %0d cycles held, bank 0 peak %0d writes outstanding, eviction wait peak %0d",
               what, hold_cycles, wb_outstanding_peak[0], wb_evict_wait_peak);
      for (int bank = 0; bank < BANKS; bank++)
        $display("WB %s: bank %0d granted %0d requests while held", what, bank,
                 wb_grant_total[bank] - grants_before[bank]);
      if (stream && wb_outstanding_peak[0] != WB_WRITES_MAX)
        fail(0, $sformatf("%s: bank 0 reached %0d writes outstanding with every B held, not %0d",
                          what, wb_outstanding_peak[0], WB_WRITES_MAX));

      // writes go on once B returns
      answered = mem_answered(0);
      writes_before = wb_aw_total[0];
      memory_hold_b(0, 1'b0);
      run_cycles(2000);
      $display("WB %s: after the release %0d B and %0d new writes in 2000 cycles", what,
               mem_answered(0) - answered, wb_aw_total[0] - writes_before);
      if (mem_answered(0) - answered < longint'(WB_WRITES_MAX))
        fail(0, $sformatf("%s: only %0d B taken in 2000 cycles after the release", what,
                          mem_answered(0) - answered));
      if (wb_aw_total[0] == writes_before)
        fail(0, $sformatf("%s: no write issued in 2000 cycles after the release", what));
    endtask

    static task test_wb_slots_full();
      for (int set = 0; set < 3; set++)
        for (int tag = 0; tag < 24; tag++)
          pool.push_back(make_line(0, set * 5 + 2, longint'(tag) + 81000, SET_BITS));
      for (int index = 0; index < 48; index++)
        pool.push_back(make_line(1 + index % 3, int'($urandom_range(SETS - 1)),
                                 longint'(index) + 82000, SET_BITS));
      for (int core = 0; core < CORES; core++) begin
        issue_pct[core] = 80;
        load_pct[core] = 30;
        store_pct[core] = 45;
        evict_pct[core] = 15;
        read_uncached_pct[core] = 6;
        write_uncached_pct[core] = 2;
        atomic_pct[core] = 2;
        capacity[core] = 8;
      end
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 20, 90, 1'b1, 1'b0);
      mem_commit_at_b(0, 1'b1);

      // dirty victims of distinct lines fill every write slot
      slots_full_phase(4000, 1'b1, "stream");
      wait_idle(64);
      check_inclusion("after the stream");

      // random stores and evictions on a small pool, so lines come back while their writes wait
      random_all(1'b1);
      run_cycles(1000);
      slots_full_phase(6000, 1'b0, "first random hold");
      run_cycles(2000);
      checkpoint();
      slots_full_phase(3000, 1'b0, "second random hold");
      checkpoint();
      random_all(1'b0);
      wait_idle(64);
      mem_commit_at_b(0, 1'b0);
    endtask


    // A read of a dirty victim whose B is held is forwarded from the writeback buffer while the
    // fills of other misses arrive with one free cycle in three. Direct R beats leave first, so
    // the two forwarded beats leave in two of the free cycles, and the B, released when the first
    // forwarded beat leaves, arrives between them. Rounds move the read against the fills until
    // that order is seen.
    static task test_wb_forward_b_between();
      int bank;
      int between;
      bank = 1;
      between = 0;
      mem_commit_at_b(bank, 1'b1);
      for (int round = 0; round < 8 && between == 0; round++) begin
        logic [47:0] addr;
        logic [41:0] line;
        bit written;
        longint since;
        longint b_cycle;
        addr = fresh(bank, 21 + 61 * round, round);
        line = addr[47:6];
        make_dirty(addr, 1'b0);
        mem_hold_line(bank, line, 1'b1);
        push_out(addr, 1'b1, written);
        if (!written) begin
          mem_hold_line(bank, line, 1'b0);
          continue;
        end
        settle("victim written with its B held");

        wb_watch_line = line;
        wb_watch_data = mem_waiting_data(bank, line);
        wb_watch_beat[0] = -1;
        wb_watch_beat[1] = -1;
        wb_watch_on = 1'b1;
        memory_knobs(bank, 40, 100, 1'b0, 1'b0);
        since = cycle_count;
        for (int index = 0; index < 24; index++) begin
          @(negedge clk);
          push(2 + index % 6, CMD_LOAD, fresh(bank, 300 + 61 * round + index, index % 8));
          if (index == 10 + round) push(1, CMD_READ_UNCACHED, addr);
          run_cycles(3);
        end
        settle("forward among streaming fills");
        wb_watch_on = 1'b0;
        mem_hold_line(bank, line, 1'b0);
        memory_knobs(bank, 20, 100, 1'b0, 1'b0);
        wait_idle(32);

        b_cycle = b_since(line, since) ? wb_b_cycle[line] : -1;
        $display("WB round %0d line %h: forwarded beats at cycles %0d and %0d, B at cycle %0d",
                 round, {line, 6'd0}, wb_watch_beat[0], wb_watch_beat[1], b_cycle);
        if (wb_watch_beat[0] < 0 || wb_watch_beat[1] < 0)
          fail(addr, "read of a victim whose B was held not forwarded from the writeback buffer");
        else if (b_cycle < 0) fail(addr, "no B for the victim after its release");
        else if (b_cycle > wb_watch_beat[0] && b_cycle < wb_watch_beat[1]) between++;
        if (yl2_ref_l1_state(1, longint'(line)) != ST_I)
          yl2_ref_fail(1, longint'(addr), "ReadUncached left a copy in the L1");
        csr_tests::csr_expect_memory_latest(addr, "victim after its B");
      end
      mem_commit_at_b(bank, 1'b0);
      if (between == 0) fail(0, "no B arrived between the two beats of a forwarded read");
    endtask

  endclass

  `TB_TEST(wb_forward_b_held, wb_tests::test_wb_forward_b_held())
  `TB_TEST(wb_b_error, wb_tests::test_wb_b_error())
  `TB_TEST(wb_forward_b_between, wb_tests::test_wb_forward_b_between())
  `TB_TEST(wb_slots_full, wb_tests::test_wb_slots_full())
