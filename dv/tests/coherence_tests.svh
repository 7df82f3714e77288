  class coherence_tests;

    // grant table rows: request and set-up, then the expected sharers, owner and dirty bit
    static function bit grant_row(input int index, output int kind, output int setup,
                                  output int sharers, output int owner, output int dirty);
      case (index)
        0: begin kind = ASK_LOAD; setup = SETUP_MISS; sharers = 'b0000_0001; owner = 0; dirty = 0; end
        1: begin kind = ASK_LOAD; setup = SETUP_CLEAN; sharers = 'b0000_0001; owner = 0; dirty = 0; end
        2: begin kind = ASK_LOAD; setup = SETUP_DIRTY; sharers = 'b0000_0001; owner = 0; dirty = 1; end
        3: begin kind = ASK_LOAD; setup = SETUP_OTHERS; sharers = 'b0000_0111; owner = NONE; dirty = 0; end
        4: begin kind = ASK_LOAD; setup = SETUP_OWNER_E; sharers = 'b0000_0011; owner = NONE; dirty = 0; end
        5: begin kind = ASK_LOAD; setup = SETUP_OWNER_M; sharers = 'b0000_0011; owner = NONE; dirty = 1; end
        6: begin kind = ASK_STORE; setup = SETUP_MISS; sharers = 'b0000_0001; owner = 0; dirty = 0; end
        7: begin kind = ASK_STORE; setup = SETUP_CLEAN; sharers = 'b0000_0001; owner = 0; dirty = 0; end
        8: begin kind = ASK_STORE; setup = SETUP_DIRTY; sharers = 'b0000_0001; owner = 0; dirty = 1; end
        9: begin kind = ASK_STORE; setup = SETUP_OTHERS; sharers = 'b0000_0001; owner = 0; dirty = 0; end
        10: begin kind = ASK_STORE; setup = SETUP_OWNER_E; sharers = 'b0000_0001; owner = 0; dirty = 0; end
        11: begin kind = ASK_STORE; setup = SETUP_OWNER_M; sharers = 'b0000_0001; owner = 0; dirty = 1; end
        12: begin kind = ASK_STORE; setup = SETUP_SELF_ONLY; sharers = 'b0000_0001; owner = 0; dirty = ANY; end
        13: begin kind = ASK_STORE; setup = SETUP_SELF_OTHERS; sharers = 'b0000_0001; owner = 0; dirty = ANY; end
        14: begin kind = ASK_EVICT; setup = SETUP_SELF_ONLY; sharers = 'b0000_0000; owner = NONE; dirty = ANY; end
        15: begin kind = ASK_EVICT; setup = SETUP_SELF_OTHERS; sharers = 'b0000_0010; owner = NONE; dirty = ANY; end
        16: begin kind = ASK_EVICT; setup = SETUP_SELF_E; sharers = 'b0000_0000; owner = NONE; dirty = 0; end
        17: begin kind = ASK_EVICT; setup = SETUP_SELF_M; sharers = 'b0000_0000; owner = NONE; dirty = 1; end
        18: begin kind = ASK_EVICT_CLEAN_ANYWAY; setup = SETUP_MISS; sharers = SKIP; owner = NONE; dirty = ANY; end
        19: begin kind = ASK_EVICT_DIRTY_ANYWAY; setup = SETUP_MISS; sharers = SKIP; owner = NONE; dirty = ANY; end
        20: begin kind = ASK_EVICT_CLEAN_ANYWAY; setup = SETUP_CLEAN; sharers = 'b0000_0000; owner = NONE; dirty = 0; end
        21: begin kind = ASK_EVICT_DIRTY_ANYWAY; setup = SETUP_CLEAN; sharers = 'b0000_0000; owner = NONE; dirty = 0; end
        22: begin kind = ASK_EVICT_DIRTY_ANYWAY; setup = SETUP_DIRTY; sharers = 'b0000_0000; owner = NONE; dirty = 1; end
        23: begin kind = ASK_EVICT_DIRTY_ANYWAY; setup = SETUP_OTHERS; sharers = 'b0000_0110; owner = NONE; dirty = ANY; end
        24: begin kind = ASK_EVICT_DIRTY_ANYWAY; setup = SETUP_OWNER_M; sharers = 'b0000_0010; owner = 1; dirty = ANY; end
        25: begin kind = ASK_READ_UNCACHED; setup = SETUP_MISS; sharers = SKIP; owner = NONE; dirty = ANY; end
        26: begin kind = ASK_READ_UNCACHED; setup = SETUP_CLEAN; sharers = 'b0000_0000; owner = NONE; dirty = 0; end
        27: begin kind = ASK_READ_UNCACHED; setup = SETUP_DIRTY; sharers = 'b0000_0000; owner = NONE; dirty = 1; end
        28: begin kind = ASK_READ_UNCACHED; setup = SETUP_OTHERS; sharers = 'b0000_0110; owner = NONE; dirty = ANY; end
        29: begin kind = ASK_READ_UNCACHED; setup = SETUP_OWNER_E; sharers = 'b0000_0010; owner = NONE; dirty = ANY; end
        30: begin kind = ASK_READ_UNCACHED; setup = SETUP_OWNER_M; sharers = 'b0000_0010; owner = NONE; dirty = 1; end
        default: begin
          // WriteUncached and Atomic after each of the first six set-ups
          if (index >= 31 + 18) return 1'b0;
          kind = ASK_WRITE_PART + (index - 31) / 6;
          setup = (index - 31) % 6;
          sharers = 0;
          owner = NONE;
          dirty = 1;
        end
      endcase
      return 1'b1;
    endfunction

    // every row of the grant table
    static task test_grant_table();
      int kind;
      int setup;
      int sharers;
      int owner;
      int dirty;
      for (int index = 0; grant_row(index, kind, setup, sharers, owner, dirty); index++)
        grant_case(kind, setup, sharers, owner, dirty);
    endtask

    // a request that meets an eviction of the same line
    static task test_evict_snoop();
      grant_ready_pct[0] = 30;
      for (int held = 0; held < 3; held++)
        for (int kind = 0; kind < 5; kind++)
          for (int delay = -2; delay <= 3; delay++) begin
            logic [47:0] addr;
            addr = fresh_address(delay & 7);
            case (held)
              0: setup_line(addr, SETUP_SELF_OTHERS);
              1: setup_line(addr, SETUP_SELF_E);
              default: setup_line(addr, SETUP_SELF_M);
            endcase
            if (delay < 0) begin
              ask(1, crossing_kind(kind), addr);
              run_cycles(-delay);
              push(0, CMD_EVICT, addr);
            end else begin
              push(0, CMD_EVICT, addr);
              run_cycles(delay);
              ask(1, crossing_kind(kind), addr);
            end
            wait_idle(20);
            push(3, CMD_READ_UNCACHED, addr);
            wait_idle(20);
          end
    endtask

    // a snoop to core 0 right behind its own grant for the line
    static task test_grant_snoop();
      for (int variant = 0; variant < 8; variant++)
        for (int delay = 0; delay <= 6; delay++) begin
          logic [47:0] addr;
          addr = fresh_address(delay);
          grant_ready_pct[0] = variant[0] ? 30 : 100;
          ack_delay_max[0] = variant[0] ? 6 : 0;
          case (variant / 2)
            0: begin
              push(0, CMD_LOAD, addr);
              run_cycles(delay);
              push(1, CMD_STORE, addr);
            end
            1: begin
              push(0, CMD_STORE, addr);
              run_cycles(delay);
              push(1, CMD_LOAD, addr);
            end
            2: begin
              setup_line(addr, SETUP_SELF_OTHERS);
              push(0, CMD_STORE, addr);
              run_cycles(delay);
              push(1, CMD_STORE, addr);
            end
            default: begin
              setup_line(addr, SETUP_SELF_OTHERS);
              push(0, CMD_STORE, addr);
              run_cycles(delay);
              ask(2, ASK_WRITE_PART + delay % 3, addr);
            end
          endcase
          wait_idle(20);
          push(3, CMD_READ_UNCACHED, addr);
          wait_idle(20);
        end
      grant_ready_pct[0] = 100;
      ack_delay_max[0] = 0;
    endtask

    // Upgrades from sharers that lose their copies first
    static task test_upgrade_lost();
      for (int variant = 0; variant < 4; variant++)
        for (int delay = 0; delay <= 3; delay++) begin
          logic [47:0] addr;
          addr = fresh_address(delay);
          push(0, CMD_LOAD, addr);
          wait_idle(8);
          push(1, CMD_LOAD, addr);
          wait_idle(8);
          if (variant >= 2) begin
            push(2, CMD_LOAD, addr);
            wait_idle(8);
          end
          push(0, CMD_STORE, addr);
          run_cycles(delay);
          case (variant)
            0: push(1, CMD_STORE, addr);
            1: ask(3, ASK_WRITE_PART, addr);
            2: begin
              push(1, CMD_STORE, addr);
              push(2, CMD_STORE, addr);
            end
            default: ask(3, ASK_ATOMIC, addr);
          endcase
          wait_idle(20);
          push(4, CMD_READ_UNCACHED, addr);
          wait_idle(20);
        end
    endtask

    // back-invalidations of held victims against Upgrades, one hot set per bank
    static task test_victim_upgrade();
      for (int bank = 0; bank < BANKS; bank++)
        for (int tag = 0; tag < 24; tag++) pool.push_back(make_line(bank, 3, longint'(tag) + 100, SET_BITS));
      for (int core = 0; core < CORES; core++) begin
        load_pct[core] = 55;
        store_pct[core] = 40;
        evict_pct[core] = 5;
        read_uncached_pct[core] = 0;
        write_uncached_pct[core] = 0;
        atomic_pct[core] = 0;
        snoop_ready_pct[core] = 60;
        grant_ready_pct[core] = 80;
      end
      random_all(1'b1);
      for (int round = 0; round < 6; round++) begin
        run_cycles(4000);
        checkpoint();
      end
    endtask

    // several cores miss on one line together
    static task test_merged_miss();
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 300, 100, 1'b1, 1'b0);
      for (int variant = 0; variant < 6; variant++)
        for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
          logic [47:0] addr;
          addr = fresh_address(repeat_index);
          for (int core = 0; core < CORES; core++) begin
            logic [47:0] word_addr;
            word_addr = {addr[47:6], 3'(core), 3'd0};
            case (variant)
              0: push(core, CMD_LOAD, word_addr);
              1: push(core, CMD_STORE, word_addr);
              2: push(core, core[0] ? CMD_STORE : CMD_LOAD, word_addr);
              3: if (core < 2) push(core, core == 0 ? CMD_LOAD : CMD_STORE, word_addr);
              4: push(core, core == 5 ? CMD_READ_UNCACHED : CMD_LOAD, word_addr);
              default: if (core < 4) push(core, core == 3 ? CMD_READ_UNCACHED : CMD_STORE, word_addr);
            endcase
          end
          wait_idle(20);
          push(0, CMD_READ_UNCACHED, addr);
          push(0, CMD_FLUSH, addr);
          wait_idle(20);
        end
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 20, 100, 1'b1, 1'b0);
    endtask

    // same line and same set, one to three cycles apart
    static task test_back_to_back();
      for (int delay = 1; delay <= 3; delay++)
        for (int pattern = 0; pattern < 4; pattern++)
          for (int same_line = 0; same_line < 2; same_line++) begin
            logic [47:0] first;
            logic [47:0] second;
            first = fresh_address(pattern);
            second = same_line != 0 ? first : {first[47:8+SET_BITS] + 1'b1, first[7+SET_BITS:0]};
            push(0, pattern[0] ? CMD_STORE : CMD_LOAD, first);
            run_cycles(delay);
            push(1, pattern[1] ? CMD_STORE : CMD_LOAD, second);
            run_cycles(delay);
            push(2, CMD_LOAD, second);
            push(0, CMD_LOAD, second);
            wait_idle(20);
            push(3, CMD_READ_UNCACHED, first);
            push(3, CMD_READ_UNCACHED, second);
            wait_idle(20);
          end
    endtask

    // hits of other cores go on while one core holds its grant channel
    static task test_grant_backpressure();
      logic [47:0] lines[48];
      longint start;
      for (int index = 0; index < 48; index++) begin
        lines[index] = address(0, index % SETS, longint'(index) + 300, 0);
        push(1, CMD_LOAD, lines[index]);
      end
      push(1, CMD_FLUSH, '0);
      wait_idle(40);

      grant_hold[0] = 1'b1;
      for (int index = 0; index < 16; index++) push(0, CMD_LOAD, lines[index]);
      run_cycles(500);
      for (int index = 16; index < 48; index++) push(2, CMD_LOAD, lines[index]);
      start = cycle_count;
      wait_core_limit(2, 3000);
      if (core_busy[2])
        yl2_ref_fail(2, longint'(lines[16]),
                     "hits of core 2 did not complete while core 0 held its grant channel");
      while (cycle_count < start + 4000) @(posedge clk);
      grant_hold[0] = 1'b0;
      wait_idle(40);
    endtask

    // dirty victims while bank 0 holds every write response
    static task test_writeback_full();
      for (int set = 0; set < 2; set++)
        for (int tag = 0; tag < 24; tag++) pool.push_back(make_line(0, set, longint'(tag) + 500, SET_BITS));
      for (int core = 0; core < CORES; core++) begin
        load_pct[core] = 20;
        store_pct[core] = 60;
        evict_pct[core] = 20;
        read_uncached_pct[core] = 0;
        write_uncached_pct[core] = 0;
        atomic_pct[core] = 0;
        capacity[core] = 8;
      end
      memory_hold_b(0, 1'b1);
      random_all(1'b1);
      run_cycles(6000);
      memory_hold_b(0, 1'b0);
      run_cycles(4000);
      checkpoint();
      memory_hold_b(0, 1'b1);
      run_cycles(3000);
      memory_hold_b(0, 1'b0);
      run_cycles(2000);
    endtask

    // uncached requests against a line an L1 holds
    static task test_uncached_owner();
      for (int held = 0; held < 3; held++)
        for (int kind = ASK_READ_UNCACHED; kind <= ASK_WRITE_FULL; kind++) begin
          logic [47:0] addr;
          addr = fresh_address(kind);
          case (held)
            0: setup_line(addr, SETUP_OWNER_M);
            1: setup_line(addr, SETUP_OWNER_E);
            default: setup_line(addr, SETUP_OTHERS);
          endcase
          ask(0, kind, addr);
          push_write(4, {addr[47:6], 6'd32}, 64'hFF00_0000_0000_00FF, 1'b0);
          wait_idle(20);
          push(3, CMD_READ_UNCACHED, addr);
          wait_idle(20);
        end

      // owner stores racing uncached writes and reads
      for (int round = 0; round < 8; round++) begin
        logic [47:0] addr;
        addr = fresh_address(0);
        for (int index = 0; index < 12; index++) begin
          push(1, CMD_STORE, {addr[47:6], 3'(index), 3'd0});
          if (index % 3 == 0) ask(0, ASK_WRITE_PART + round % 2, addr);
          if (index % 3 == 1) push(2, CMD_READ_UNCACHED, addr);
          if (index % 4 == 2) ask(3, ASK_ATOMIC, {addr[47:6], 3'(index), 3'd0});
        end
        wait_idle(20);
        push(3, CMD_READ_UNCACHED, addr);
        wait_idle(20);
      end
    endtask

    // every atomic operation, both sizes, on lines in several states
    static task test_atomics();
      logic [63:0] operands[4];
      logic [47:0] counter;
      logic [63:0] expected;
      operands[0] = 64'h8000_0000_8000_0001;
      operands[1] = 64'h0000_0001_7FFF_FFFF;
      operands[2] = 64'hFFFF_FFFF_FFFF_FFFE;
      operands[3] = 64'h1234_5678_9ABC_DEF0;
      for (int op = AMO_SWAP; op <= AMO_MAXU; op++)
        for (int size = 0; size < 2; size++)
          for (int setup = 0; setup < 4; setup++) begin
            logic [47:0] addr;
            addr = fresh_address(op);
            case (setup)
              1: setup_line(addr, SETUP_OWNER_M);
              2: setup_line(addr, SETUP_OTHERS);
              3: setup_line(addr, SETUP_DIRTY);
              default: ;
            endcase
            if (size == 0) addr[2] = 1'(op);
            push_atomic(0, addr, op, 1'(size), operands[(op + setup) % 4]);
            wait_idle(20);
            push(3, CMD_READ_UNCACHED, addr);
            wait_idle(20);
          end

      // a shared counter
      counter = fresh_address(5);
      expected = {16'hC0DE, counter};
      for (int core = 0; core < CORES; core++)
        for (int count = 0; count < 10; count++) begin
          push_atomic(core, counter, AMO_ADD, 1'b1, 64'(core * 16) + 64'(count) + 1);
          expected += 64'(core * 16) + 64'(count) + 1;
        end
      wait_idle(20);
      push(0, CMD_LOAD, counter);
      wait_idle(20);
      if (AMO_EN != 0 && last_load[0] != expected)
        yl2_ref_fail(0, longint'(counter), $sformatf(
                     "counter after 80 atomic adds is %h, expected %h", last_load[0], expected));
    endtask

    // atomics without the ALU: error grant and no effect
    static task test_amo_off();
      for (int setup = 0; setup < 4; setup++)
        for (int op = AMO_SWAP; op <= AMO_MAXU; op++) begin
          logic [47:0] addr;
          addr = fresh_address(op);
          case (setup)
            1: setup_line(addr, SETUP_OWNER_M);
            2: setup_line(addr, SETUP_OTHERS);
            3: setup_line(addr, SETUP_DIRTY);
            default: ;
          endcase
          push_atomic(0, addr, op, 1'(op & 1), 64'h5555_AAAA_5555_AAAA);
          wait_idle(20);
          push(3, CMD_READ_UNCACHED, addr);
          wait_idle(20);
        end
    endtask

    static task test_smoke();
      logic [47:0] addr;
      addr = address(1, 5, 7, 2);
      push(0, CMD_LOAD, addr);
      push(1, CMD_LOAD, addr);
      wait_idle(16);
      push(2, CMD_STORE, addr);
      wait_idle(16);
      push(0, CMD_READ_UNCACHED, address(2, 9, 7, 0));
      push_write(3, address(3, 9, 7, 0), 64'h0000_00FF_0000_FF00, 1'b1);
      wait_idle(16);
      push(4, CMD_LOAD, address(3, 9, 7, 1));
      wait_idle(16);
    endtask

  endclass

  `TB_TEST(smoke, coherence_tests::test_smoke())
  `TB_TEST(grant_table, coherence_tests::test_grant_table())
  `TB_TEST(evict_snoop, coherence_tests::test_evict_snoop())
  `TB_TEST(grant_snoop, coherence_tests::test_grant_snoop())
  `TB_TEST(upgrade_lost, coherence_tests::test_upgrade_lost())
  `TB_TEST(victim_upgrade, coherence_tests::test_victim_upgrade())
  `TB_TEST(merged_miss, coherence_tests::test_merged_miss())
  `TB_TEST(back_to_back, coherence_tests::test_back_to_back())
  `TB_TEST(grant_backpressure, coherence_tests::test_grant_backpressure())
  `TB_TEST(writeback_full, coherence_tests::test_writeback_full())
  `TB_TEST(uncached_owner, coherence_tests::test_uncached_owner())
  `TB_TEST(atomics, coherence_tests::test_atomics())
  `TB_TEST(amo_off, coherence_tests::test_amo_off())
