  longint cover_next_tag = 90000;
  int cover_next_region = 0;

  // consecutive cycles with six or more cores presenting a request
  int cover_traffic_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || $countones(core_req_valid) < 6) cover_traffic_cycles <= 0;
    else cover_traffic_cycles <= cover_traffic_cycles + 1;
  end

  class cover_tests;

    static function logic [47:0] cover_address(input int bank, input int set, input int word);
      cover_next_tag++;
      return address(bank, set % SETS, cover_next_tag, word);
    endfunction

    // a 4 KiB region of its own, for prefetcher training
    static function logic [47:0] cover_region();
      cover_next_region++;
      return 48'h0000_9000_0000 + 48'(cover_next_region) * 48'h1000;
    endfunction

    static function void cover_fail(input logic [47:0] addr, input string text);
      yl2_ref_fail(-1, longint'(addr), text);
    endfunction

    // Every core sends misses to one bank whose memory answers late, so the bank's miss
    // entries and request credits run out and the cores hold their requests valid.
    static function void full_traffic(input int bank, input int per_core);
      memory_knobs(bank, 400, 100, 1'b0, 1'b0);
      for (int core = 0; core < CORES; core++) begin
        max_outstanding[core] = 16;
        for (int index = 0; index < per_core; index++)
          push(core, index % 2 == 0 ? CMD_STORE : CMD_LOAD,
               cover_address(bank, core * per_core + index, index % 8));
      end
    endfunction

    static task wait_full_traffic(input int cycles, input string what);
      for (int count = 0; count < 4000 && cover_traffic_cycles < cycles; count++) @(posedge clk);
      if (cover_traffic_cycles < cycles)
        cover_fail(0, $sformatf("%s: six or more cores never requested for %0d cycles in a row", what,
                                cycles));
    endtask

    static function void window_check(input longint start, input string what);
      for (int index = 0; index < yl2_ref_line_count(); index++) begin
        logic [47:0] addr;
        addr = {42'(yl2_ref_line_at(index)), 6'd0};
        yl2_ref_window_final(longint'(addr[47:6]), csr_tests::csr_memory_data(addr),
                             csr_tests::csr_memory_poison(addr), start, what);
      end
    endfunction

    // flush-all started and completed while six or more cores keep requesting
    static task test_cover_flush_full_traffic();
      longint start;
      longint done;
      string what;
      what = "flush-all under full traffic";
      full_traffic(0, 16);
      wait_full_traffic(80, what);
      csr_tests::csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_FLUSH_DONE);
      csr_tests::csr_flush_start(start);
      if (cover_traffic_cycles < 64)
        cover_fail(0, $sformatf("%s: full traffic ended before the flush started (%0d cycles)", what,
                                cover_traffic_cycles));
      csr_tests::csr_flush_wait(start, 400_000, done);
      if (done >= 0) $display("COVER flush-all under full traffic done in %0d cycles", done - start);
      memory_knobs(0, 20, 100, 1'b0, 1'b0);
      wait_idle(32);
      window_check(start, "memory after flush-all under full traffic");
      csr_tests::csr_write("IRQ_ENABLE", 32'h0);
      check_inclusion(what);
    endtask

    // reset while a flush-all runs under full traffic
    static task test_cover_reset_full_traffic();
      longint start;
      string what;
      what = "reset during flush-all under full traffic";
      full_traffic(0, 16);
      wait_full_traffic(80, what);
      csr_tests::csr_write("IRQ_ENABLE", 32'h7F);
      csr_tests::csr_flush_start(start);
      run_cycles(16);
      if (cover_traffic_cycles < 64 || irq)
        cover_fail(0, $sformatf("%s: traffic of %0d cycles, irq %0d when the reset came", what,
                                cover_traffic_cycles, irq));

      reset_assert();
      $display("COVER reset %0d cycles into the flush, %0d cycles of full traffic",
               cycle_count - start, cover_traffic_cycles);
      run_cycles(3 + int'($urandom_range(10)));
      reset_models();
      memory_knobs(0, 20, 100, 1'b0, 1'b0);
      for (int core = 0; core < CORES; core++) push(core, CMD_LOAD, cover_address(core % BANKS, core, 0));
      reset_release();
      csr_tests::csr_check_all_reset("after a reset during flush-all under full traffic");
      @(negedge clk);
      if (irq) cover_fail(0, "irq high after a reset during flush-all under full traffic");
      wait_idle(20);
    endtask

    static task share_all(input logic [47:0] addr, input string what);
      for (int core = 0; core < CORES; core++) begin
        push(core, CMD_LOAD, addr);
        wait_idle(8);
      end
      wait_idle(20);
      check_dir(addr, 8'hFF, NONE, 0, what);
    endtask

    // requests and prefetches that meet a line shared by all eight cores
    static task test_cover_all_sharers();
      logic [47:0] addr;
      logic [47:0] region;
      int serial;
      longint dropped_before[BANKS];
      longint dropped_after[BANKS];

      addr = cover_address(0, 40, 0);
      share_all(addr, "Upgrade against seven others");
      push(0, CMD_STORE, addr);
      wait_idle(20);
      check_dir(addr, 8'h01, 0, -1, "Upgrade against seven others");

      addr = cover_address(1, 41, 0);
      share_all(addr, "EvictClean from one of eight sharers");
      push(3, CMD_EVICT, addr);
      wait_idle(20);
      check_dir(addr, 8'hF7, NONE, 0, "EvictClean from one of eight sharers");

      addr = cover_address(2, 42, 0);
      share_all(addr, "I/O read of a line with eight sharers");
      serial = io_push_read(3, addr, 1, 5, IO_INCR);
      io_tests::io_wait(20);
      io_tests::io_expect_line(serial, addr, io_tests::io_memory_line(addr),
                               "I/O read of a line with eight sharers");
      check_dir(addr, 8'hFF, NONE, 0, "I/O read of a line with eight sharers");

      addr = cover_address(3, 43, 0);
      share_all(addr, "I/O write of a line with eight sharers");
      void'(io_push_write(4, addr, 1, 5, IO_INCR, IO_STRB_FULL));
      io_tests::io_wait(20);
      check_dir(addr, 8'h00, NONE, 1, "I/O write of a line with eight sharers");
      for (int core = 0; core < CORES; core++)
        if (yl2_ref_l1_state(core, longint'(addr[47:6])) != ST_I)
          yl2_ref_fail(core, longint'(addr), "L1 copy left after a full-line I/O write");

      // Lines 7 and 8 of a region are shared by all cores. Core 0 then reads lines 4, 5 and 6,
      // which trains a stride of one and prefetches lines 7 and 8 at the reset degree of two.
      region = cover_region();
      share_all(region + 48'd7 * 48'd64, "line 7 of the prefetch region");
      share_all(region + 48'd8 * 48'd64, "line 8 of the prefetch region");
      for (int bank = 0; bank < BANKS; bank++)
        csr_tests::csr_counter(bank, CSR_EV_PREF_DROPPED, dropped_before[bank]);
      for (int offset = 4; offset <= 6; offset++) begin
        push(0, CMD_LOAD, region + 48'(offset) * 48'd64);
        wait_idle(8);
      end
      wait_idle(20);
      for (int bank = 0; bank < BANKS; bank++)
        csr_tests::csr_counter(bank, CSR_EV_PREF_DROPPED, dropped_after[bank]);
      for (int bank = 0; bank < BANKS; bank++) begin
        longint expected;
        expected = dropped_before[bank] + ((bank == 3 || bank == 0) ? 1 : 0);
        if (dropped_after[bank] != expected)
          cover_fail(region, $sformatf("bank %0d dropped %0d prefetches, expected %0d", bank,
                                       dropped_after[bank] - dropped_before[bank],
                                       expected - dropped_before[bank]));
      end
      check_dir(region + 48'd7 * 48'd64, 8'hFF, NONE, 0, "prefetched line 7");
      check_dir(region + 48'd8 * 48'd64, 8'hFF, NONE, 0, "prefetched line 8");
    endtask

    static function void force_tag_bit(input int bank, input int set, input int index,
                                       input bit value);
      logic [2047:0] row;
      row = tag_row(bank, set);
      if (row[index] != value) csr_tests::csr_flip_tag(bank, set, index);
    endfunction

    static function void force_state_bit(input int bank, input int set, input int index,
                                         input bit value);
      logic [2047:0] row;
      row = state_row(bank, set);
      if (row[index] != value) csr_tests::csr_flip_state(bank, set, index);
    endfunction

    // One way of a set holds a correctable error that comes back every cycle, so every lookup of
    // the set is replayed, and another way of the set takes an uncorrectable error.
    static task ecc_replay_case(input bit state_array, input int set);
      logic [47:0] stuck_line;
      logic [47:0] fatal_line;
      int stuck_way;
      int fatal_way;
      int word_bits;
      int stuck_index;
      logic [63:0] stuck_word;
      logic [DIR_BITS-1:0] dir;
      longint corrected_before;
      longint fatal_before;
      longint corrected_after;
      longint fatal_after;
      longint start;
      string what;
      int bank;

      bank = 2;
      what = state_array ? "state array" : "tag array";
      stuck_line = cover_address(bank, set, 0);
      fatal_line = cover_address(bank, set, 0);
      push(1, CMD_LOAD, stuck_line);
      push(1, CMD_EVICT, stuck_line);
      push(1, CMD_LOAD, fatal_line);
      push(1, CMD_EVICT, fatal_line);
      wait_idle(20);
      if (!dir_lookup(stuck_line[47:6], stuck_way, dir) || !dir_lookup(fatal_line[47:6], fatal_way, dir))
      begin
        cover_fail(stuck_line, $sformatf("%s: lines of the set not in the L2", what));
        return;
      end
      word_bits = state_array ? state_word_bits : tag_word_bits;
      stuck_index = stuck_way * word_bits + word_bits - 1;
      stuck_word = state_array ? csr_tests::csr_state_word(bank, set, stuck_way) :
          csr_tests::csr_tag_word(bank, set, stuck_way);
      csr_tests::csr_counter(bank, state_array ? CSR_EV_STATE_CORRECTED : CSR_EV_TAG_CORRECTED,
                             corrected_before);
      csr_tests::csr_counter(bank, state_array ? CSR_EV_STATE_FATAL : CSR_EV_TAG_FATAL, fatal_before);

      // check bits of the fatal way, or a state word the code cannot mistake for poison
      @(negedge clk);
      if (state_array) begin
        yl2_ref_poison_beats(longint'(fatal_line[47:6]), 3);
        csr_tests::csr_flip_state(bank, set, fatal_way * word_bits + 4);
        csr_tests::csr_flip_state(bank, set, fatal_way * word_bits + 9);
      end else begin
        csr_tests::csr_flip_tag(bank, set, fatal_way * word_bits + word_bits - 1);
        csr_tests::csr_flip_tag(bank, set, fatal_way * word_bits + word_bits - 2);
      end

      start = cycle_count;
      for (int count = 0; count < 320; count++) begin
        @(negedge clk);
        if (state_array) force_state_bit(bank, set, stuck_index, ~stuck_word[word_bits-1]);
        else force_tag_bit(bank, set, stuck_index, ~stuck_word[word_bits-1]);
        case (count)
          0: push(4, CMD_LOAD, stuck_line);
          120: push(5, CMD_LOAD, stuck_line);
          200: push(6, CMD_READ_UNCACHED, stuck_line);
          default: ;
        endcase
      end
      @(negedge clk);
      if (state_array) force_state_bit(bank, set, stuck_index, stuck_word[word_bits-1]);
      else force_tag_bit(bank, set, stuck_index, stuck_word[word_bits-1]);
      wait_idle(20);

      for (int core = 4; core <= 5; core++)
        if (yl2_ref_l1_state(core, longint'(stuck_line[47:6])) != ST_S)
          yl2_ref_fail(core, longint'(stuck_line), $sformatf(
                       "%s: load under a recurring corrected error not served", what));
      csr_tests::csr_counter(bank, state_array ? CSR_EV_STATE_CORRECTED : CSR_EV_TAG_CORRECTED,
                             corrected_after);
      csr_tests::csr_counter(bank, state_array ? CSR_EV_STATE_FATAL : CSR_EV_TAG_FATAL, fatal_after);
      $display("COVER %s: %0d corrected and %0d uncorrectable lookups", what,
               corrected_after - corrected_before, fatal_after - fatal_before);
      if (corrected_after - corrected_before < 2)
        cover_fail(stuck_line, $sformatf("%s: %0d corrected lookups under a recurring error", what,
                                         corrected_after - corrected_before));
      if (fatal_after == fatal_before)
        cover_fail(fatal_line, $sformatf("%s: uncorrectable word not counted", what));
      check_dir(stuck_line, 8'b0011_0000, NONE, 0, $sformatf("%s: line after the replays", what));
      if (state_array) csr_tests::csr_expect_l1(fatal_line, 8'h00, ST_I, what);
    endtask

    static task test_cover_ecc_replay();
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      ecc_replay_case(1'b0, 21);
      ecc_replay_case(1'b1, 26);
      csr_tests::csr_write("ERR_LOG", 32'h1);
      csr_tests::csr_clear_status(32'h7F);

      // The end-of-test back door check would read the retired ways as present lines, whose
      // words the specification leaves open, so the test ends here.
      for (int core = 0; core < CORES; core++) push(core, CMD_FLUSH, '0);
      wait_idle(64);
      finish(yl2_ref_errors() == 0, "reference model");
    endtask

    // maintenance held busy by an owner that keeps its snoop, with the refused writes
    static task test_cover_apb_busy();
      logic [47:0] addr;
      logic [31:0] status;
      bit error;

      addr = cover_address(1, 50, 0);
      push(2, CMD_STORE, addr);
      wait_idle(20);
      snoop_ready_pct[2] = 0;
      csr_tests::csr_mnt_start_address(CSR_MNT_CLEAN, addr, error);
      if (error) cover_fail(addr, "MNT_CMD refused while idle");
      run_cycles(40);
      csr_tests::csr_read("STATUS", status);
      if (!status[1])
        cover_fail(addr, $sformatf("STATUS %h not busy while the owner holds the clean's snoop", status));
      csr_tests::csr_write_refused("MNT_CMD", 32'(CSR_MNT_INVALIDATE), "maintenance busy");
      csr_tests::csr_write_refused("FLUSH_CMD", 32'h1, "maintenance busy");
      csr_tests::csr_write_refused("IDENT", 32'hFFFF_FFFF, "read-only");
      csr_tests::csr_write_refused("STATUS", 32'h0, "read-only");
      csr_tests::csr_expect("IDENT", 32'h594C_3201, 32'hFFFF_FFFF, "after a refused write");

      snoop_ready_pct[2] = 100;
      csr_tests::csr_mnt_finish("clean held by the owner's snoop");
      wait_idle(20);
      check_dir(addr, 8'b0000_0100, NONE, 0, "line after the clean");
      csr_tests::csr_expect_memory_latest(addr, "memory after the clean");
    endtask

    // every core leaves its grants waiting, so the grant buffers and credits of one bank fill
    static task test_cover_grant_backlog();
      logic [47:0] lines[$];
      for (int core = 0; core < CORES; core++) begin
        grant_ready_pct[core] = 0;
        max_outstanding[core] = 16;
      end
      for (int core = 0; core < CORES; core++)
        for (int index = 0; index < 12; index++) begin
          lines.push_back(cover_address(0, core * 12 + index, 0));
          push(core, CMD_LOAD, lines[lines.size()-1]);
        end
      run_cycles(600);
      for (int core = 0; core < CORES; core++) grant_ready_pct[core] = 100;
      wait_idle(20);
      foreach (lines[index])
        if (yl2_ref_l1_state(index / 12, longint'(lines[index][47:6])) == ST_I)
          yl2_ref_fail(index / 12, longint'(lines[index]), "load not served after the grant backlog");
    endtask

    // every burst type by every size, and by every length class, legal or not
    static task test_cover_io_sweep();
      int lengths[8] = '{0, 1, 3, 7, 15, 2, 40, 255};
      for (int write = 0; write < 2; write++)
        for (int burst = 0; burst < 4; burst++) begin
          for (int size = 0; size < 8; size++) begin
            logic [47:0] addr;
            addr = io_tests::io_page() + 48'h100;
            if (write != 0) void'(io_push_write(size, addr, 1, size, 2'(burst), IO_STRB_RANDOM));
            else void'(io_push_read(size, addr, 1, size, 2'(burst)));
          end
          io_tests::io_wait(8);
          for (int length = 0; length < 8; length++) begin
            logic [47:0] addr;
            addr = io_tests::io_page();
            if (write != 0)
              void'(io_push_write(8 + length, addr, lengths[length], 5, 2'(burst), IO_STRB_RANDOM));
            else void'(io_push_read(8 + length, addr, lengths[length], 5, 2'(burst)));
          end
          io_tests::io_wait(8);
        end
    endtask

  endclass

  `TB_TEST(cover_io_sweep, cover_tests::test_cover_io_sweep())
  `TB_TEST(cover_apb_busy, cover_tests::test_cover_apb_busy())
  `TB_TEST(cover_grant_backlog, cover_tests::test_cover_grant_backlog())
  `TB_TEST(cover_flush_full_traffic, cover_tests::test_cover_flush_full_traffic())
  `TB_TEST(cover_reset_full_traffic, cover_tests::test_cover_reset_full_traffic())
  `TB_TEST(cover_all_sharers, cover_tests::test_cover_all_sharers())
  `TB_TEST(cover_ecc_replay, cover_tests::test_cover_ecc_replay())
