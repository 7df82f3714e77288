  longint cover_next_tag = 90000;
  int cover_next_region = 0;

  // consecutive cycles with six or more cores presenting a request
  int cover_traffic_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || $countones(core_req_valid) < 6) cover_traffic_cycles <= 0;
    else cover_traffic_cycles <= cover_traffic_cycles + 1;
  end

  // memory read beats answered with DECERR, per bank
  int cover_decerr_beats[BANKS];

  // snoop responses whose last beat is poisoned, per core
  int cover_srsp_poisoned[CORES];

  // errors of bank 0 that found no place to wait
  int cover_errors_lost = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int bank = 0; bank < BANKS; bank++)
        if (m_axi_rvalid[bank] && m_axi_rready[bank] && m_axi_rresp[bank*2+:2] == 2'b11)
          cover_decerr_beats[bank]++;
      for (int core = 0; core < CORES; core++)
        if (core_srsp_valid[core] && core_srsp_ready[core] && core_srsp_last[core] &&
            core_srsp_has_data[core] && core_srsp_poison[core])
          cover_srsp_poisoned[core]++;
      if (u_top.gen_bank[0].u_bank.bk_err_valid && u_top.gen_bank[0].u_bank.bk_err_lost)
        cover_errors_lost++;
    end
  end

  // lines of the error meeting rounds: read hits with an uncorrectable word in each beat, the
  // ways that hold them, and misses whose fills return read errors
  logic [47:0] cover_meet_hits[$];
  int cover_meet_ways[$];
  logic [47:0] cover_meet_misses[$];

  // cycles in which a grant data buffer of each core is full
  `define COVER_GNTD_FULL(c, b) u_top.gen_cport[c].u_cport.u_cport_sva.gen_bank[b].gntd_full
  `define COVER_GNTD_CORE(c) \
    `COVER_GNTD_FULL(c, 0), `COVER_GNTD_FULL(c, 1), `COVER_GNTD_FULL(c, 2), \
        `COVER_GNTD_FULL(c, 3)
  int cover_gntd_full_cycles[CORES];

  function automatic void cover_gntd_watch(input int core, input bit full0, input bit full1,
                                            input bit full2, input bit full3);
    if (full0 || full1 || full2 || full3) cover_gntd_full_cycles[core]++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cover_gntd_watch(0, `COVER_GNTD_CORE(0));
      cover_gntd_watch(1, `COVER_GNTD_CORE(1));
      cover_gntd_watch(2, `COVER_GNTD_CORE(2));
      cover_gntd_watch(3, `COVER_GNTD_CORE(3));
      cover_gntd_watch(4, `COVER_GNTD_CORE(4));
      cover_gntd_watch(5, `COVER_GNTD_CORE(5));
      cover_gntd_watch(6, `COVER_GNTD_CORE(6));
      cover_gntd_watch(7, `COVER_GNTD_CORE(7));
    end
  end

  `undef COVER_GNTD_CORE
  `undef COVER_GNTD_FULL

  // places taken in the W order queue of bank 0, largest and cycles full
  int cover_w_order_peak = 0;
  int cover_w_order_full_cycles = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(u_top.gen_bank[0].u_bank.u_mem.u_w_order.count) > cover_w_order_peak)
        cover_w_order_peak = int'(u_top.gen_bank[0].u_bank.u_mem.u_w_order.count);
      if (int'(u_top.gen_bank[0].u_bank.u_mem.u_w_order.count) >= 16) cover_w_order_full_cycles++;
    end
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
        yl2_ref_state_lost(longint'(fatal_line[47:6]));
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

    // grants of one opcode to a core and line since a cycle, with the last of them
    static function int cover_grants_of(input int core, input logic [47:0] addr,
                                        input logic [3:0] opcode, input longint since,
                                        output err_grant_t grant);
      int count;
      count = 0;
      foreach (err_grants[index])
        if (err_grants[index].core == core && err_grants[index].line == addr[47:6] &&
            err_grants[index].opcode == opcode && err_grants[index].cycle >= since) begin
          grant = err_grants[index];
          count++;
        end
      return count;
    endfunction

    // a line whose beat 1 memory returns with ruser set
    static function void cover_poison_in_memory(input logic [47:0] addr);
      error_tests::err_poke_beat({addr[47:6], 6'd32}, 1'b1);
      yl2_ref_poison_beats(longint'(addr[47:6]), 'b10);
    endfunction

    // poisoned grants of ReadUnique and Upgrade, and a poisoned snoop response
    static task test_cover_poison_grants();
      logic [47:0] addr;
      err_grant_t grant;
      longint start;
      int poisoned_before[CORES];
      int with_data;
      int second;

      // store miss on a line whose beat 1 comes back from memory poisoned
      addr = cover_address(1, 60, 0);
      cover_poison_in_memory(addr);
      start = cycle_count;
      push(2, CMD_STORE, addr);
      wait_idle(20);
      if (cover_grants_of(2, addr, OPC_READ_UNIQUE, start, grant) != 1)
        cover_fail(addr, "ReadUnique of a poisoned line not granted once");
      else if (grant.state != 2'(ST_E) || !grant.has_data || grant.poison != 2'b10)
        cover_fail(addr, $sformatf("ReadUnique of a poisoned line granted state %0d data %0d poison %b, expected E with data poisoned on beat 1",
                                   grant.state, grant.has_data, grant.poison));
      check_dir(addr, 8'b0000_0100, 2, -1, "ReadUnique of a poisoned line");

      // Cores 0 and 1 share a poisoned line and store to it in the same cycle. The Upgrade looked
      // up second finds its copy invalidated by the first, so it is served as a ReadUnique: the
      // first core answers its snoop with the Modified line, beat 1 still poisoned, and the
      // second core is granted E with that data.
      addr = cover_address(2, 61, 0);
      cover_poison_in_memory(addr);
      push(0, CMD_LOAD, addr);
      wait_idle(8);
      push(1, CMD_LOAD, addr);
      wait_idle(20);
      check_dir(addr, 8'b0000_0011, NONE, -1, "poisoned line shared by cores 0 and 1");
      foreach (poisoned_before[core]) poisoned_before[core] = cover_srsp_poisoned[core];
      @(negedge clk);
      start = cycle_count;
      push(0, CMD_STORE, addr);
      push(1, CMD_STORE, addr);
      wait_idle(20);
      with_data = 0;
      second = -1;
      for (int core = 0; core < 2; core++) begin
        if (cover_grants_of(core, addr, OPC_UPGRADE, start, grant) != 1) begin
          cover_fail(addr, $sformatf("Upgrade of core %0d not granted once", core));
          continue;
        end
        if (grant.state != 2'(ST_E))
          cover_fail(addr, $sformatf("Upgrade of core %0d granted state %0d", core, grant.state));
        if (grant.has_data) begin
          with_data++;
          second = core;
          if (grant.poison != 2'b10)
            cover_fail(addr, $sformatf("Upgrade of core %0d granted with poison %b, expected 10", core,
                                       grant.poison));
        end
      end
      if (with_data != 1)
        cover_fail(addr, $sformatf("%0d of the two racing Upgrades granted with data, expected 1",
                                   with_data));
      if (second >= 0) begin
        if (cover_srsp_poisoned[1-second] == poisoned_before[1-second])
          cover_fail(addr, $sformatf("core %0d answered the snoop without a poisoned beat", 1 - second));
        check_dir(addr, 8'(1 << second), second, -1, "poisoned line after the racing Upgrades");
      end
    endtask

    // fills answered with read errors until one is DECERR
    static task test_cover_read_decerr();
      int bank;
      logic [47:0] first;
      int decerr_before;
      bank = 3;
      decerr_before = cover_decerr_beats[bank];
      error_tests::err_read_errors(bank, 100);
      for (int index = 0; index < 16 && cover_decerr_beats[bank] == decerr_before; index++) begin
        logic [47:0] addr;
        longint start;
        addr = cover_address(bank, 70 + index, 0);
        if (index == 0) first = addr;
        yl2_ref_poison_beats(longint'(addr[47:6]), 'b11);
        start = cycle_count;
        push(0, CMD_LOAD, addr);
        wait_idle(16);
        error_tests::err_expect_grant(0, addr, start, 2'b11, "fill answered with a read error");
      end
      error_tests::err_read_errors(bank, 0);
      if (cover_decerr_beats[bank] == decerr_before)
        cover_fail(first, "none of 16 fills answered with errors was DECERR");
      csr_tests::csr_expect_log(CSR_LOG_READ_RESPONSE, bank, 0, 0, first, 1'b1, -1, 1,
                                "fills answered with read errors");
      csr_tests::csr_expect("IRQ_STATUS", (32'h1 << CSR_IRQ_MEM_READ) | (32'h1 << CSR_IRQ_OVERFLOW),
                            32'h7F, "fills answered with read errors");

      // the bank still serves misses
      push(1, CMD_STORE, cover_address(bank, 90, 0));
      wait_idle(16);
      csr_tests::csr_write("ERR_LOG", 32'h1);
      csr_tests::csr_clear_status(32'h7F);
    endtask

    // one beat holding a correctable and an uncorrectable word
    static task test_cover_data_mixed_beat();
      int bank;
      logic [47:0] addr;
      logic [ERR_WORD_BITS-1:0] good;
      longint corrected[2];
      longint uncorrectable[2];
      longint start;
      int way;
      logic [DIR_BITS-1:0] dir;
      bank = 3;

      addr = cover_address(bank, 80, 0);
      push(1, CMD_STORE, {addr[47:6], 3'd5, 3'd0});
      push(1, CMD_EVICT, addr);
      wait_idle(20);
      if (!dir_lookup(addr[47:6], way, dir)) begin
        cover_fail(addr, "line not in the L2 after its eviction");
        return;
      end
      csr_tests::csr_counter(bank, CSR_EV_DATA_CORRECTED, corrected[0]);
      csr_tests::csr_counter(bank, CSR_EV_DATA_UNCORRECTABLE, uncorrectable[0]);
      good = error_tests::err_data_word(addr, 1, 2);
      @(negedge clk);
      error_tests::err_flip_data(addr, 1, 2, 7);
      error_tests::err_flip_data(addr, 1, 6, 3);
      error_tests::err_flip_data(addr, 1, 6, 20);
      yl2_ref_poison_beats(longint'(addr[47:6]), 'b10);
      start = cycle_count;
      push(0, CMD_LOAD, addr);
      wait_idle(20);

      error_tests::err_expect_grant(0, addr, start, 2'b10, "beat with a corrected and an uncorrectable word");
      csr_tests::csr_counter(bank, CSR_EV_DATA_CORRECTED, corrected[1]);
      csr_tests::csr_counter(bank, CSR_EV_DATA_UNCORRECTABLE, uncorrectable[1]);
      if (corrected[1] - corrected[0] != 1 || uncorrectable[1] - uncorrectable[0] != 1)
        cover_fail(addr, $sformatf("%0d corrected and %0d uncorrectable beats counted, expected one each",
                                   corrected[1] - corrected[0], uncorrectable[1] - uncorrectable[0]));
      csr_tests::csr_expect_log(CSR_LOG_DATA, bank, way, 1, addr, 1'b1, error_tests::err_set(addr), 0,
                                "beat with a corrected and an uncorrectable word");
      if (error_tests::err_data_word(addr, 1, 2) != good)
        cover_fail(addr, $sformatf("array word %h after the read, expected the corrected %h",
                                   error_tests::err_data_word(addr, 1, 2), good));
      csr_tests::csr_write("ERR_LOG", 32'h1);
      csr_tests::csr_clear_status(32'h7F);
    endtask

    // Misses in two sets of bank 0 full of dirty lines read their lines and write their victims
    // back while the memory answers every read and write with an error, so R and B errors arrive
    // together and the bank has more memory response errors than it can keep.
    static task test_cover_error_lost();
      logic [47:0] dirty[$];
      logic [47:0] misses[$];
      logic [31:0] log;
      longint start;
      int lost_before;
      int bank;
      bank = 0;
      for (int set = 110; set < 112; set++)
        for (int way = 0; way < 16; way++) begin
          dirty.push_back(cover_address(bank, set, way % 8));
          push(4 + way % 4, CMD_STORE, dirty[dirty.size()-1]);
          push(4 + way % 4, CMD_EVICT, dirty[dirty.size()-1]);
        end
      wait_idle(20);
      lost_before = cover_errors_lost;

      // reads answered as late as writes, so the R and B errors of one miss come together
      memory_knobs(bank, 20, 100, 1'b0, 1'b0);
      error_tests::err_read_errors(bank, 100);
      start = cycle_count;
      for (int core = 0; core < 4; core++)
        for (int index = 0; index < 6; index++) begin
          logic [47:0] addr;
          addr = cover_address(bank, 110 + index % 2, 0);
          yl2_ref_poison_beats(longint'(addr[47:6]), 'b11);
          push(core, CMD_LOAD, addr);
          misses.push_back(addr);
        end
      wait_idle(20);
      error_tests::err_read_errors(bank, 0);
      memory_knobs(bank, 20, 100, 1'b0, 1'b0);

      foreach (misses[index])
        error_tests::err_expect_grant(index / 6, misses[index], start, 2'b11,
                                      "fill answered with a read error");
      $display("COVER %0d errors of bank %0d found no place to wait", cover_errors_lost - lost_before,
               bank);
      if (cover_errors_lost == lost_before)
        cover_fail(misses[0], "every error of the bank found a place to wait");
      csr_tests::csr_read("ERR_LOG", log);
      if (!log[0] || !log[1] || int'(log[9:8]) != bank)
        cover_fail(misses[0], $sformatf("ERR_LOG %h, expected valid with overflow from bank %0d", log,
                                        bank));
      csr_tests::csr_expect("IRQ_STATUS", (32'h1 << CSR_IRQ_MEM_READ) | (32'h1 << CSR_IRQ_MEM_WRITE) |
                            (32'h1 << CSR_IRQ_OVERFLOW), 32'h7F, "errors lost");
      csr_tests::csr_write("ERR_LOG", 32'h1);
      csr_tests::csr_clear_status(32'h7F);
    endtask

    // core 0 leaves its grants waiting while every bank has four of its loads
    static task test_cover_grant_buffers_full();
      logic [47:0] lines[$];
      longint read_start;
      max_outstanding[0] = 16;
      grant_ready_pct[0] = 0;
      for (int bank = 0; bank < BANKS; bank++)
        for (int index = 0; index < 4; index++) begin
          lines.push_back(cover_address(bank, 100 + index, index));
          push(0, CMD_LOAD, lines[lines.size()-1]);
        end
      for (int count = 0; count < 2000 && !core_gnt_valid[0]; count++) @(posedge clk);
      run_cycles(300);
      if (core_gnt_valid[0] !== 1'b1) cover_fail(lines[0], "no grant waiting at core 0");
      grant_ready_pct[0] = 100;
      wait_idle(20);
      foreach (lines[index])
        if (yl2_ref_l1_state(0, longint'(lines[index][47:6])) == ST_I)
          yl2_ref_fail(0, longint'(lines[index]), "load not served after the grants waited");
      if (cover_gntd_full_cycles[0] == 0)
        cover_fail(lines[0], "no grant data buffer of core 0 was full");

      // cores 1 to 3 leave their grants waiting while every bank sends each of them four
      // ReadUncached lines
      lines.delete();
      read_start = cycle_count;
      for (int core = 1; core < 4; core++) begin
        max_outstanding[core] = 16;
        grant_ready_pct[core] = 0;
        for (int bank = 0; bank < BANKS; bank++)
          for (int index = 0; index < 4; index++) begin
            lines.push_back(cover_address(bank, 110 + 4 * core + index, index));
            push(core, CMD_READ_UNCACHED, lines[lines.size()-1]);
          end
      end
      run_cycles(600);
      for (int core = 1; core < 4; core++) begin
        if (core_gnt_valid[core] !== 1'b1)
          cover_fail(lines[0], $sformatf("no grant waiting at core %0d", core));
        grant_ready_pct[core] = 100;
      end
      wait_idle(20);
      foreach (lines[index]) begin
        err_grant_t grant;
        if (cover_grants_of(1 + index / 16, lines[index], OPC_READ_UNCACHED, read_start, grant) != 1)
          cover_fail(lines[index], "ReadUncached not granted once after the grants waited");
      end
      $display("COVER grant data buffers full in %0d, %0d, %0d and %0d cycles at cores 0 to 3",
               cover_gntd_full_cycles[0], cover_gntd_full_cycles[1], cover_gntd_full_cycles[2],
               cover_gntd_full_cycles[3]);
      for (int core = 1; core < 4; core++)
        if (cover_gntd_full_cycles[core] == 0)
          cover_fail(0, $sformatf("no grant data buffer of core %0d held four lines", core));
    endtask

    // lookups of one set of bank 2 whose replay read the array rather than the corrected row
    static function bit cover_replay_read(input int set, output bit uncorrectable);
      logic [SET_BITS-1:0] t3_set;
      t3_set = u_top.gen_bank[2].u_bank.u_tagpipe.u_dec.t3_hdr[8+:SET_BITS];
      uncorrectable = (u_top.gen_bank[2].u_bank.u_tagpipe.u_dec.tag_err_double |
                       u_top.gen_bank[2].u_bank.u_tagpipe.u_dec.state_err_double) != '0;
      return u_top.gen_bank[2].u_bank.u_tagpipe.u_dec.t3_valid &&
          u_top.gen_bank[2].u_bank.u_tagpipe.u_dec.t3_ecc_replayed &&
          !u_top.gen_bank[2].u_bank.u_tagpipe.u_dec.ecc_stale && int'(t3_set) == set &&
          (uncorrectable || (u_top.gen_bank[2].u_bank.u_tagpipe.u_dec.tag_err_single |
                             u_top.gen_bank[2].u_bank.u_tagpipe.u_dec.state_err_single) != '0);
    endfunction

    static function bit cover_replay_ordered(input int set);
      logic [SET_BITS-1:0] t3_set;
      t3_set = u_top.gen_bank[2].u_bank.u_tagpipe.u_dec.t3_hdr[8+:SET_BITS];
      return u_top.gen_bank[2].u_bank.u_tagpipe.u_dec.t3_valid &&
          u_top.gen_bank[2].u_bank.u_tagpipe.u_dec.done_ecc_t3 && int'(t3_set) == set;
    endfunction

    // A correctable error in one way of a set of bank 2 comes back every cycle while ReadUncached
    // hits keep the bank's data array busy, so the lookup pipeline is held now and then and a
    // replay can read the array after the correction. Whenever a lookup of the set is sent to
    // replay, an invalid way of the set takes an uncorrectable error, up to six ways, so a replay
    // that reads the array finds both kinds.
    static task ecc_held_case(input bit state_array, input int set);
      logic [47:0] stuck_line;
      logic [47:0] hot[8];
      logic [63:0] stuck_word;
      int bank;
      int stuck_way;
      int word_bits;
      int stuck_index;
      int injected;
      int ordered;
      int replays_read;
      int replays_uncorrectable;
      int next_core;
      bit broken[16];
      logic [DIR_BITS-1:0] dir;
      longint corrected[2];
      longint fatal[2];
      string what;

      bank = 2;
      what = state_array ? "state array under data pressure" : "tag array under data pressure";
      stuck_line = cover_address(bank, set, 0);
      push(1, CMD_LOAD, stuck_line);
      push(1, CMD_EVICT, stuck_line);
      for (int index = 0; index < 8; index++) begin
        hot[index] = cover_address(bank, set + 4 * (index + 1), index);
        push(2, CMD_LOAD, hot[index]);
        push(2, CMD_EVICT, hot[index]);
      end
      wait_idle(20);
      if (!dir_lookup(stuck_line[47:6], stuck_way, dir)) begin
        cover_fail(stuck_line, $sformatf("%s: line not in the L2", what));
        return;
      end
      word_bits = state_array ? state_word_bits : tag_word_bits;
      stuck_index = stuck_way * word_bits + word_bits - 1;
      stuck_word = state_array ? csr_tests::csr_state_word(bank, set, stuck_way) :
          csr_tests::csr_tag_word(bank, set, stuck_way);
      csr_tests::csr_counter(bank, state_array ? CSR_EV_STATE_CORRECTED : CSR_EV_TAG_CORRECTED,
                             corrected[0]);
      csr_tests::csr_counter(bank, state_array ? CSR_EV_STATE_FATAL : CSR_EV_TAG_FATAL, fatal[0]);

      foreach (broken[way]) broken[way] = 1'b0;
      injected = 0;
      ordered = 0;
      replays_read = 0;
      replays_uncorrectable = 0;
      next_core = 4;
      for (int count = 0;
           count < 3000 && (replays_uncorrectable == 0 || replays_read == replays_uncorrectable);
           count++) begin
        bit uncorrectable;
        @(negedge clk);
        if (state_array) force_state_bit(bank, set, stuck_index, ~stuck_word[word_bits-1]);
        else force_tag_bit(bank, set, stuck_index, ~stuck_word[word_bits-1]);
        if (cover_replay_read(set, uncorrectable)) begin
          replays_read++;
          if (uncorrectable) replays_uncorrectable++;
        end

        // two bits of the next invalid way, after every other lookup sent to replay
        if (cover_replay_ordered(set)) ordered++;
        if (cover_replay_ordered(set) && ordered % 2 == 0 && injected < 6) begin
          for (int way = 0; way < 16; way++) begin
            if (way == stuck_way || broken[way] || csr_tests::csr_way_valid(bank, set, way)) continue;
            broken[way] = 1'b1;
            if (state_array) begin
              csr_tests::csr_flip_state(bank, set, way * word_bits + 4);
              csr_tests::csr_flip_state(bank, set, way * word_bits + 9);
            end else begin
              csr_tests::csr_flip_tag(bank, set, way * word_bits + word_bits - 1);
              csr_tests::csr_flip_tag(bank, set, way * word_bits + word_bits - 2);
            end
            injected++;
            break;
          end
        end

        for (int core = 0; core < 4; core++)
          if (cmd_queue[core].size() < 2)
            push(core, CMD_READ_UNCACHED, hot[(core + count) % 8]);
        if (count % 24 == 0) begin
          push(next_core, CMD_LOAD, stuck_line);
          push(next_core, CMD_EVICT, stuck_line);
          next_core = next_core == 7 ? 4 : next_core + 1;
        end
      end
      @(negedge clk);
      if (state_array) force_state_bit(bank, set, stuck_index, stuck_word[word_bits-1]);
      else force_tag_bit(bank, set, stuck_index, stuck_word[word_bits-1]);
      wait_idle(20);

      csr_tests::csr_counter(bank, state_array ? CSR_EV_STATE_CORRECTED : CSR_EV_TAG_CORRECTED,
                             corrected[1]);
      csr_tests::csr_counter(bank, state_array ? CSR_EV_STATE_FATAL : CSR_EV_TAG_FATAL, fatal[1]);
      $display("COVER %s: %0d replays read the array, %0d with an uncorrectable word, %0d ways broken, %0d corrected and %0d uncorrectable lookups",
               what, replays_read, replays_uncorrectable, injected, corrected[1] - corrected[0],
               fatal[1] - fatal[0]);
      if (replays_uncorrectable == 0 || replays_read == replays_uncorrectable)
        cover_fail(stuck_line, $sformatf("%s: no replay read the array with %s", what,
                                         replays_uncorrectable == 0 ? "an uncorrectable word" :
                                         "the correctable word alone"));
      if (corrected[1] - corrected[0] < 2)
        cover_fail(stuck_line, $sformatf("%s: %0d corrected lookups under a recurring error", what,
                                         corrected[1] - corrected[0]));
      if (injected > 0 && fatal[1] == fatal[0])
        cover_fail(stuck_line, $sformatf("%s: uncorrectable words not counted", what));
      check_dir(stuck_line, 8'h00, NONE, 0, $sformatf("%s: line after the replays", what));
    endtask

    static task test_cover_ecc_replay_held();
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      ecc_held_case(1'b0, 45);
      ecc_held_case(1'b1, 50);
      csr_tests::csr_write("ERR_LOG", 32'h1);
      csr_tests::csr_clear_status(32'h7F);

      // the retired ways hold words the specification leaves open, so the test ends here
      for (int core = 0; core < CORES; core++) push(core, CMD_FLUSH, '0);
      wait_idle(64);
      finish(yl2_ref_errors() == 0, "reference model");
    endtask

    // Bank 0's memory stops taking addresses and data while flush-all moves 24 dirty lines into
    // the writeback buffer. ReadUncached requests to 20 of those lines must then be served from the
    // buffer, and the memory opens again once the first of them is granted, so the AWs of the
    // flushed lines meet the forwarded reads at the buffer's read port.
    static task test_cover_write_order_full();
      logic [47:0] dirty[$];
      longint start;
      longint done;
      longint read_start;
      int bank;
      bank = 0;
      for (int index = 0; index < 24; index++) begin
        dirty.push_back(cover_address(bank, index, index % 8));
        push(1 + index % 2, CMD_STORE, dirty[index]);
        push(1 + index % 2, CMD_EVICT, dirty[index]);
      end
      wait_idle(20);
      foreach (dirty[index]) check_dir(dirty[index], 8'h00, NONE, 1, "dirty line before the flush");

      memory_knobs(bank, 20, 0, 1'b0, 1'b0);
      csr_tests::csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_FLUSH_DONE);
      csr_tests::csr_flush_start(start);
      run_cycles(300);
      foreach (dirty[index]) begin
        int way;
        logic [DIR_BITS-1:0] dir;
        if (dir_lookup(dirty[index][47:6], way, dir))
          cover_fail(dirty[index], "dirty line still present after the walk passed its set");
      end

      @(negedge clk);
      read_start = cycle_count;
      for (int index = 0; index < 20; index++)
        push(2 + index % 6, CMD_READ_UNCACHED, dirty[index]);
      for (int count = 0; count < 400 && (core_gnt_valid[7:2] & core_gnt_ready[7:2]) == '0; count++)
        @(posedge clk);
      if ((core_gnt_valid[7:2] & core_gnt_ready[7:2]) == '0)
        cover_fail(dirty[0], "no ReadUncached of a flushed line granted while the memory was closed");
      memory_knobs(bank, 20, 100, 1'b0, 1'b0);
      csr_tests::csr_flush_wait(start, 20_000, done);
      csr_tests::csr_write("IRQ_ENABLE", 32'h0);
      wait_idle(20);
      for (int index = 0; index < 20; index++) begin
        err_grant_t grant;
        if (cover_grants_of(2 + index % 6, dirty[index], OPC_READ_UNCACHED, read_start, grant) != 1)
          cover_fail(dirty[index], "ReadUncached of a flushed line not granted once");
      end
      $display("COVER W order queue of bank 0: peak %0d places, full in %0d cycles",
               cover_w_order_peak, cover_w_order_full_cycles);
      foreach (dirty[index]) csr_tests::csr_expect_memory_latest(dirty[index], "flushed line");
    endtask


    // Lines of bank 0 with an uncorrectable word in each beat, dirty in the L2 and held by no L1.
    static task meet_plant(input int first_set, input int count);
      int base;
      base = cover_meet_hits.size();
      for (int index = 0; index < count; index++) begin
        logic [47:0] addr;
        addr = cover_address(0, first_set + index, 0);
        cover_meet_hits.push_back(addr);
        push(index % 4, CMD_STORE, {addr[47:6], 3'd1, 3'd0});
        push(index % 4, CMD_EVICT, addr);
      end
      wait_idle(20);
      @(negedge clk);
      for (int index = base; index < cover_meet_hits.size(); index++) begin
        logic [47:0] addr;
        logic [DIR_BITS-1:0] dir;
        int way;
        addr = cover_meet_hits[index];
        way  = -1;
        if (!dir_lookup(addr[47:6], way, dir)) cover_fail(addr, "line to corrupt is not in the L2");
        cover_meet_ways.push_back(way);
        error_tests::err_flip_data(addr, 0, 2, 3);
        error_tests::err_flip_data(addr, 0, 2, 20);
        error_tests::err_flip_data(addr, 1, 5, 3);
        error_tests::err_flip_data(addr, 1, 5, 20);
        yl2_ref_poison_beats(longint'(addr[47:6]), 'b11);
      end
    endtask

    // Cores 4 to 7 miss on 16 lines whose fills return read errors, and cores 0 to 3 read the 16
    // planted lines of the round, so data errors and read response errors of bank 0 arrive
    // together.
    static task meet_storm(input int round, input int miss_set, input int latency,
                           output longint start);
      memory_knobs(0, latency, 100, 1'b0, 1'b0);
      error_tests::err_read_errors(0, 100);
      @(negedge clk);
      start = cycle_count;
      for (int index = 0; index < 16; index++) begin
        logic [47:0] addr;
        addr = cover_address(0, miss_set + index, 0);
        yl2_ref_poison_beats(longint'(addr[47:6]), 'b11);
        cover_meet_misses.push_back(addr);
        push(4 + index % 4, CMD_LOAD, addr);
      end
      for (int index = 16 * round; index < 16 * round + 16; index++)
        push(index % 4, CMD_READ_UNCACHED, cover_meet_hits[index]);
    endtask

    static task meet_settle(input int round, input longint start, input string what);
      wait_idle(20);
      error_tests::err_read_errors(0, 0);
      memory_knobs(0, 20, 100, 1'b0, 1'b0);
      for (int index = 16 * round; index < 16 * round + 16; index++) begin
        error_tests::err_expect_grant(4 + index % 4, cover_meet_misses[index], start, 2'b11,
                                      {what, ": fill answered with read errors"});
        error_tests::err_expect_grant(index % 4, cover_meet_hits[index], start, 2'b11,
                                      {what, ": read of a line with two uncorrectable beats"});
      end
    endtask

    // The log may hold only an error of the round: a data error of a planted line with its way
    // and set, or a read response error of a miss with way zero. The overflow bit is never set
    // while the log is empty.
    static task meet_check_log(input int round, input string what, output bit valid);
      logic [31:0] log;
      logic [31:0] low;
      logic [31:0] high;
      logic [31:0] set_value;
      logic [47:0] logged;
      bit known;
      csr_tests::csr_read("ERR_LOG", log);
      valid = log[0];
      if (log[1] && !log[0])
        cover_fail(0, $sformatf("%s: ERR_LOG %h holds the overflow bit without an error", what,
                                log));
      if (!log[0]) return;
      csr_tests::csr_read("ERR_ADDR_LO", low);
      csr_tests::csr_read("ERR_ADDR_HI", high);
      csr_tests::csr_read("ERR_SET", set_value);
      logged = {high[15:0], low};
      known  = 1'b0;
      if (log[9:8] != 2'd0)
        cover_fail(logged, $sformatf("%s: ERR_LOG %h names bank %0d", what, log, log[9:8]));
      if (int'(log[7:4]) == CSR_LOG_DATA) begin
        for (int index = 16 * round; index < 16 * round + 16; index++) begin
          if (cover_meet_hits[index][47:6] != logged[47:6]) continue;
          known = 1'b1;
          if (int'(log[13:10]) != cover_meet_ways[index] || log[31:16] == '0 ||
              int'(set_value) != error_tests::err_set(logged))
            cover_fail(logged, $sformatf("%s: data error logged as ERR_LOG %h ERR_SET %0d, way %0d",
                                         what, log, set_value, cover_meet_ways[index]));
        end
      end else if (int'(log[7:4]) == CSR_LOG_READ_RESPONSE) begin
        for (int index = 16 * round; index < 16 * round + 16; index++) begin
          if (cover_meet_misses[index][47:6] != logged[47:6]) continue;
          known = 1'b1;
          if (log[13:10] != '0)
            cover_fail(logged, $sformatf("%s: read response error logged with way %0d", what,
                                         log[13:10]));
        end
      end
      if (!known)
        cover_fail(logged, $sformatf("%s: ERR_LOG %h address %h is no error of the round", what,
                                     log, logged));
    endtask

    static task meet_counters(output longint values[4]);
      csr_tests::csr_counter(0, CSR_EV_READ_HIT, values[0]);
      csr_tests::csr_counter(0, CSR_EV_MISS, values[1]);
      csr_tests::csr_counter(0, CSR_EV_DATA_CORRECTED, values[2]);
      csr_tests::csr_counter(0, CSR_EV_DATA_UNCORRECTABLE, values[3]);
    endtask

    static function void meet_expect_counts(input longint counts_start[4],
                                            input longint counts_end[4], input int hits,
                                            input int misses, input int beats,
                                            input string what);
      longint expected[4];
      string names[4];
      expected = '{longint'(hits), longint'(misses), 0, longint'(beats)};
      names = '{"read hits", "misses", "corrected data beats", "uncorrectable data beats"};
      for (int index = 0; index < 4; index++)
        if (counts_end[index] - counts_start[index] != expected[index])
          cover_fail(0, $sformatf("%s: bank 0 counted %0d %s, expected %0d", what,
                                  counts_end[index] - counts_start[index], names[index],
                                  expected[index]));
    endfunction

    // Read hits of lines with an uncorrectable word in each beat and fills answered with read
    // errors meet in bank 0, round after round at other memory latencies, until an error finds
    // no place to wait. The log keeps the first error with the overflow bit, every uncorrectable
    // beat is counted, and after a clear the overflow bit is set only with a logged error.
    static task test_cover_error_meet();
      logic [47:0] first;
      logic [DIR_BITS-1:0] dir;
      int first_way;
      int latencies[6] = '{4, 12, 20, 28, 8, 16};
      int rounds;
      int lost_before;
      int logged;
      bit valid;
      longint start;
      longint counts_start[4];
      longint counts_end[4];
      logic [31:0] status;

      csr_tests::csr_write("PREF_CTRL", 32'h0);
      csr_tests::csr_write("ERR_LOG", 32'h1);
      csr_tests::csr_clear_status(32'h7F);
      lost_before = cover_errors_lost;

      // one uncorrectable word in beat 1, logged alone
      first = cover_address(0, 300, 0);
      push(0, CMD_STORE, {first[47:6], 3'd6, 3'd0});
      push(0, CMD_EVICT, first);
      wait_idle(20);
      first_way = -1;
      if (!dir_lookup(first[47:6], first_way, dir)) cover_fail(first, "first line not in the L2");
      @(negedge clk);
      error_tests::err_flip_data(first, 1, 6, 3);
      error_tests::err_flip_data(first, 1, 6, 20);
      yl2_ref_poison_beats(longint'(first[47:6]), 'b10);
      meet_counters(counts_start);
      start = cycle_count;
      push(1, CMD_READ_UNCACHED, first);
      wait_idle(20);
      error_tests::err_expect_grant(1, first, start, 2'b10, "first error");
      csr_tests::csr_expect_log(CSR_LOG_DATA, 0, first_way, 1, first, 1'b1,
                                error_tests::err_set(first), 0, "first error");

      rounds = 0;
      for (int round = 0; round < 6 && cover_errors_lost == lost_before; round++) begin
        string what;
        what = $sformatf("meeting round %0d", round);
        meet_plant(310 + 32 * round, 16);
        meet_storm(round, 326 + 32 * round, latencies[round], start);
        meet_settle(round, start, what);
        rounds++;
      end
      $display("COVER %0d errors of bank 0 found no place to wait in %0d rounds",
               cover_errors_lost - lost_before, rounds);

      csr_tests::csr_expect_log(CSR_LOG_DATA, 0, first_way, 1, first, 1'b1,
                                error_tests::err_set(first), 1,
                                "first error after the meeting rounds");
      csr_tests::csr_expect("IRQ_STATUS", (32'h1 << CSR_IRQ_DATA) | (32'h1 << CSR_IRQ_MEM_READ) |
                            (32'h1 << CSR_IRQ_OVERFLOW), 32'h7F, "after the meeting rounds");
      meet_counters(counts_end);
      meet_expect_counts(counts_start, counts_end, 1 + 16 * rounds, 32 * rounds,
                         1 + 32 * rounds, "meeting rounds");

      // the log cleared again and again while the errors of one more round arrive
      csr_tests::csr_write("ERR_LOG", 32'h1);
      csr_tests::csr_clear_status(32'h7F);
      meet_plant(310 + 32 * rounds, 16);
      meet_counters(counts_start);
      meet_storm(rounds, 326 + 32 * rounds, 12, start);
      logged = 0;
      for (int count = 0; count < 400 && idle_cycles < 20; count++) begin
        meet_check_log(rounds, "log cleared during the round", valid);
        if (valid) begin
          logged++;
          csr_tests::csr_write("ERR_LOG", 32'h1);
        end
      end
      meet_settle(rounds, start, "round with clears");
      meet_check_log(rounds, "log after the round with clears", valid);
      if (valid) logged++;
      $display("COVER %0d errors logged after clears, %0d errors lost in all", logged,
               cover_errors_lost - lost_before);
      if (logged == 0) cover_fail(0, "no error logged in a round with clears");
      csr_tests::csr_read("IRQ_STATUS", status);
      if (status[3:0] != 4'b0101)
        cover_fail(0, $sformatf("IRQ_STATUS %h after the round with clears, expected bits 0 and 2",
                                status));
      meet_counters(counts_end);
      meet_expect_counts(counts_start, counts_end, 16, 16, 32, "round with clears");

      if (cover_errors_lost == lost_before)
        cover_fail(cover_meet_hits[0], "no error of bank 0 found its hold full");
      csr_tests::csr_write("ERR_LOG", 32'h1);
      csr_tests::csr_clear_status(32'h7F);
      csr_tests::csr_write("PREF_CTRL", 32'h1821);
    endtask


    // Flush-all moves dirty lines of bank 0 into the writeback buffer while its memory is closed.
    // Every core then reads four of them with ReadUncached, so the reads are forwarded from the
    // buffer back to back, and the memory opens while they are, so the AWs of the flushed lines
    // join the W order queue while the forwards hold the buffer's read port.
    static task test_cover_write_order_forward();
      logic [47:0] dirty[$];
      longint start;
      longint done;
      longint read_start;
      int lines;
      int readers;
      int bank;
      bank = 0;
      lines = 32;
      readers = 8;
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      for (int index = 0; index < lines; index++) begin
        dirty.push_back(cover_address(bank, 64 + index, index % 8));
        push(index % 4, CMD_STORE, dirty[index]);
        push(index % 4, CMD_EVICT, dirty[index]);
      end
      wait_idle(20);
      foreach (dirty[index]) check_dir(dirty[index], 8'h00, NONE, 1, "dirty line before the flush");

      memory_knobs(bank, 20, 0, 1'b0, 1'b0);
      csr_tests::csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_FLUSH_DONE);
      csr_tests::csr_flush_start(start);
      run_cycles(300);
      foreach (dirty[index]) begin
        int way;
        logic [DIR_BITS-1:0] dir;
        if (dir_lookup(dirty[index][47:6], way, dir))
          cover_fail(dirty[index], "dirty line still present after the walk passed its set");
      end

      @(negedge clk);
      read_start = cycle_count;
      for (int index = 0; index < 4 * readers && index < lines; index++)
        push(index % readers, CMD_READ_UNCACHED, dirty[index]);
      for (int count = 0; count < 400 && (core_gnt_valid & core_gnt_ready) == '0; count++)
        @(posedge clk);
      if ((core_gnt_valid & core_gnt_ready) == '0)
        cover_fail(dirty[0],
                   "no ReadUncached of a flushed line granted while the memory was closed");
      memory_knobs(bank, 20, 100, 1'b0, 1'b0);
      csr_tests::csr_flush_wait(start, 20_000, done);
      csr_tests::csr_write("IRQ_ENABLE", 32'h0);
      wait_idle(20);
      $display("COVER W order queue of bank 0: peak %0d places, full in %0d cycles",
               cover_w_order_peak, cover_w_order_full_cycles);
      for (int index = 0; index < 4 * readers && index < lines; index++) begin
        err_grant_t grant;
        if (cover_grants_of(index % readers, dirty[index], OPC_READ_UNCACHED, read_start,
                            grant) != 1)
          cover_fail(dirty[index], "ReadUncached of a flushed line not granted once");
      end
      foreach (dirty[index]) csr_tests::csr_expect_memory_latest(dirty[index], "flushed line");
      csr_tests::csr_write("PREF_CTRL", 32'h1821);
    endtask

  endclass

  `TB_TEST(cover_error_meet, cover_tests::test_cover_error_meet())
  `TB_TEST(cover_write_order_forward, cover_tests::test_cover_write_order_forward())
  `TB_TEST(cover_write_order_full, cover_tests::test_cover_write_order_full())
  `TB_TEST(cover_ecc_replay_held, cover_tests::test_cover_ecc_replay_held())
  `TB_TEST(cover_poison_grants, cover_tests::test_cover_poison_grants())
  `TB_TEST(cover_read_decerr, cover_tests::test_cover_read_decerr())
  `TB_TEST(cover_data_mixed_beat, cover_tests::test_cover_data_mixed_beat())
  `TB_TEST(cover_error_lost, cover_tests::test_cover_error_lost())
  `TB_TEST(cover_grant_buffers_full, cover_tests::test_cover_grant_buffers_full())
  `TB_TEST(cover_io_sweep, cover_tests::test_cover_io_sweep())
  `TB_TEST(cover_apb_busy, cover_tests::test_cover_apb_busy())
  `TB_TEST(cover_grant_backlog, cover_tests::test_cover_grant_backlog())
  `TB_TEST(cover_flush_full_traffic, cover_tests::test_cover_flush_full_traffic())
  `TB_TEST(cover_reset_full_traffic, cover_tests::test_cover_reset_full_traffic())
  `TB_TEST(cover_all_sharers, cover_tests::test_cover_all_sharers())
  `TB_TEST(cover_ecc_replay, cover_tests::test_cover_ecc_replay())
