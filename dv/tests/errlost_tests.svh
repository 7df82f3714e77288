  longint errlost_next_tag = 150000;

  // lines of the current round: read hits with an uncorrectable word in each beat, the ways that
  // hold them, and misses whose fills return read errors
  logic [47:0] errlost_hits[$];
  int errlost_ways[$];
  logic [47:0] errlost_misses[$];

  class errlost_tests;

    static function logic [47:0] errlost_address(input int bank, input int set, input int word);
      errlost_next_tag++;
      return address(bank, set % SETS, errlost_next_tag, word);
    endfunction

    static function void errlost_fail(input logic [47:0] addr, input string text);
      yl2_ref_fail(-1, longint'(addr), text);
    endfunction

    static function bit errlost_in_round(input logic [47:0] addr);
      foreach (errlost_hits[index]) if (errlost_hits[index][47:6] == addr[47:6]) return 1'b1;
      foreach (errlost_misses[index]) if (errlost_misses[index][47:6] == addr[47:6]) return 1'b1;
      return 1'b0;
    endfunction

    // dirty lines of one bank, held by no L1, each with an uncorrectable word in both beats
    static task plant(input int bank, input int first_set, input int count);
      for (int index = 0; index < count; index++) begin
        logic [47:0] addr;
        addr = errlost_address(bank, first_set + index, 0);
        errlost_hits.push_back(addr);
        push(index % 4, CMD_STORE, {addr[47:6], 3'd1, 3'd0});
        push(index % 4, CMD_EVICT, addr);
      end
      wait_idle(20);

      @(negedge clk);
      foreach (errlost_hits[index]) begin
        logic [47:0] addr;
        logic [DIR_BITS-1:0] dir;
        int way;
        addr = errlost_hits[index];
        way  = -1;
        if (!dir_lookup(addr[47:6], way, dir))
          errlost_fail(addr, "line to corrupt is not in the L2");
        errlost_ways.push_back(way);
        error_tests::err_flip_data(addr, 0, 2, 3);
        error_tests::err_flip_data(addr, 0, 2, 20);
        error_tests::err_flip_data(addr, 1, 5, 3);
        error_tests::err_flip_data(addr, 1, 5, 20);
        yl2_ref_poison_beats(longint'(addr[47:6]), 'b11);
      end
    endtask

    // cores 4 to 7 miss on lines whose fills return read errors while cores 0 to 3 read the
    // planted lines, so data errors and read response errors of the bank arrive together
    static task storm(input int bank, input int miss_set, input int count, input int latency,
                      output longint start);
      memory_knobs(bank, latency, 100, 1'b0, 1'b0);
      error_tests::err_read_errors(bank, 100);
      @(negedge clk);
      start = cycle_count;
      for (int index = 0; index < count; index++) begin
        logic [47:0] addr;
        addr = errlost_address(bank, miss_set + index, 0);
        yl2_ref_poison_beats(longint'(addr[47:6]), 'b11);
        errlost_misses.push_back(addr);
        push(4 + index % 4, CMD_LOAD, addr);
      end
      foreach (errlost_hits[index]) push(index % 4, CMD_READ_UNCACHED, errlost_hits[index]);
    endtask

    static task settle(input int bank, input longint start, input string what);
      wait_idle(20);
      error_tests::err_read_errors(bank, 0);
      memory_knobs(bank, 20, 100, 1'b0, 1'b0);
      foreach (errlost_misses[index])
        error_tests::err_expect_grant(4 + index % 4, errlost_misses[index], start, 2'b11,
                                      {what, ": fill answered with read errors"});
      foreach (errlost_hits[index])
        error_tests::err_expect_grant(index % 4, errlost_hits[index], start, 2'b11,
                                      {what, ": read of a line with two uncorrectable beats"});
    endtask

    static task counters(input int bank, output longint values[4]);
      csr_tests::csr_counter(bank, CSR_EV_READ_HIT, values[0]);
      csr_tests::csr_counter(bank, CSR_EV_MISS, values[1]);
      csr_tests::csr_counter(bank, CSR_EV_DATA_CORRECTED, values[2]);
      csr_tests::csr_counter(bank, CSR_EV_DATA_UNCORRECTABLE, values[3]);
    endtask

    // A store to a planted line is a miss as well, so a round of 16 lines counts 16 read hits,
    // 32 misses and 32 uncorrectable beats. Read response errors are not data errors.
    static function void expect_counts(input int bank, input longint counts_start[4],
                                       input longint counts_end[4], input int lines,
                                       input string what);
      longint expected[4];
      string names[4];
      expected = '{longint'(lines), longint'(2 * lines), 0, longint'(2 * lines)};
      names = '{"read hits", "misses", "corrected data beats", "uncorrectable data beats"};
      for (int index = 0; index < 4; index++)
        if (counts_end[index] - counts_start[index] != expected[index])
          errlost_fail(0, $sformatf("%s: bank %0d counted %0d %s, expected %0d", what, bank,
                                    counts_end[index] - counts_start[index], names[index],
                                    expected[index]));
    endfunction

    // Only the round's bank had errors since the clear, so the log holds one of them.
    static task check_log(input int bank, input string what, output logic [31:0] log);
      logic [31:0] low;
      logic [31:0] high;
      logic [47:0] logged;
      csr_tests::csr_read("ERR_LOG", log);
      if (!log[0]) begin
        errlost_fail(0, $sformatf("%s: ERR_LOG %h not valid after a round of errors", what, log));
        return;
      end
      csr_tests::csr_read("ERR_ADDR_LO", low);
      csr_tests::csr_read("ERR_ADDR_HI", high);
      logged = {high[15:0], low};
      if (int'(log[9:8]) != bank)
        errlost_fail(logged, $sformatf("%s: ERR_LOG %h names bank %0d, expected %0d", what, log,
                                       log[9:8], bank));
      if (int'(log[7:4]) != CSR_LOG_DATA && int'(log[7:4]) != CSR_LOG_READ_RESPONSE)
        errlost_fail(logged, $sformatf("%s: ERR_LOG %h holds kind %0d", what, log, log[7:4]));
      if (!errlost_in_round(logged))
        errlost_fail(logged, $sformatf("%s: logged address %h is no line of the round", what,
                                       logged));
    endtask

    // the address of the first lost error, in ERR_LOST_LO and ERR_LOST_HI
    static task read_lost(output bit held, output logic [47:0] lost, output logic [31:0] high);
      logic [31:0] low;
      csr_tests::csr_read("ERR_LOST_LO", low);
      csr_tests::csr_read("ERR_LOST_HI", high);
      held = high[31];
      lost = {high[15:0], low};
    endtask

    static task clear_log(input string what);
      bit held;
      logic [47:0] lost;
      logic [31:0] high;
      csr_tests::csr_write("ERR_LOG", 32'h1);
      csr_tests::csr_clear_status(32'h7F);
      csr_tests::csr_expect("ERR_LOG", 32'h0, 32'hFFFF_FFFF, what);
      read_lost(held, lost, high);
      if (high != '0 || lost != '0)
        errlost_fail(lost, $sformatf("%s: ERR_LOST_HI %h ERR_LOST_LO %h after a clear", what,
                                     high, lost[31:0]));
    endtask

    // Rounds of errors in one bank at varied memory latency, each after a clear, until an error
    // finds no place to wait. The held address must name a line of that round in that bank.
    static task lose_in_bank(input int bank, input int round_limit, output logic [47:0] lost,
                             output logic [31:0] log);
      int latencies[10] = '{4, 12, 20, 28, 8, 16, 24, 6, 10, 14};
      int rounds;
      bit held;
      logic [31:0] high;
      longint start;
      longint counts_start[4];
      longint counts_end[4];

      held   = 1'b0;
      rounds = 0;
      for (int round = 0; round < round_limit && !held; round++) begin
        string what;
        what = $sformatf("bank %0d round %0d", bank, round);
        errlost_hits.delete();
        errlost_ways.delete();
        errlost_misses.delete();
        clear_log(what);

        counters(bank, counts_start);
        plant(bank, 8 + 32 * round, 16);
        storm(bank, 24 + 32 * round, 16, latencies[round % 10], start);
        settle(bank, start, what);
        counters(bank, counts_end);
        expect_counts(bank, counts_start, counts_end, 16, what);

        check_log(bank, what, log);
        read_lost(held, lost, high);
        rounds++;
        if (!held) continue;

        $display("ERRLOST bank %0d: ERR_LOST_HI %h ERR_LOST_LO %h after %0d rounds, ERR_LOG %h",
                 bank, high, lost[31:0], rounds, log);
        if (high[30:16] != '0)
          errlost_fail(lost, $sformatf("%s: ERR_LOST_HI %h has bits 30:16 set", what, high));
        if (!errlost_in_round(lost))
          errlost_fail(lost, $sformatf("%s: lost address %h is no line of the round", what,
                                       lost));
        if (int'(lost[7:6]) != bank)
          errlost_fail(lost, $sformatf("%s: lost address %h is of bank %0d, expected %0d",
                                       what, lost, lost[7:6], bank));
        if (!log[1])
          errlost_fail(lost, $sformatf("%s: ERR_LOG %h without the overflow bit after a loss",
                                       what, log));
      end

      if (!held)
        errlost_fail(0, $sformatf("no error of bank %0d lost in %0d rounds", bank, round_limit));
    endtask

    // The first lost address is held until the next clear, so later losses in bank 0, the
    // lowest bank, must leave the address of bank 3 and the logged error in place.
    static task keep_first_loss(input logic [47:0] first, input logic [31:0] first_log,
                                input int round_limit);
      int lost_before;
      int rounds;
      bit held;
      logic [47:0] lost;
      logic [31:0] high;
      longint start;

      lost_before = cover_errors_lost;
      rounds = 0;
      for (int round = 0; round < round_limit && cover_errors_lost == lost_before; round++) begin
        string what;
        what = $sformatf("bank 0 round %0d after the loss in bank 3", round);
        errlost_hits.delete();
        errlost_ways.delete();
        errlost_misses.delete();
        plant(0, 328 + 32 * round, 16);
        storm(0, 344 + 32 * round, 16, 4, start);
        settle(0, start, what);
        rounds++;

        read_lost(held, lost, high);
        if (!held || lost != first)
          errlost_fail(lost, $sformatf("%s: ERR_LOST_HI %h ERR_LOST_LO %h, expected the held %h",
                                       what, high, lost[31:0], first));
        csr_tests::csr_expect("ERR_LOG", first_log, 32'hFFFF_FFFF, what);
      end
      $display("ERRLOST %0d errors of bank 0 lost in %0d rounds after the loss in bank 3",
               cover_errors_lost - lost_before, rounds);
      if (cover_errors_lost == lost_before)
        errlost_fail(0, $sformatf("no error of bank 0 lost in %0d rounds after the loss in bank 3",
                                  round_limit));
    endtask

    static task test_error_lost_banks();
      logic [31:0] prefetch;
      logic [47:0] lost;
      logic [31:0] log;
      csr_tests::csr_read("PREF_CTRL", prefetch);
      csr_tests::csr_write("PREF_CTRL", 32'h0);

      for (int bank = 0; bank < BANKS; bank++) lose_in_bank(bank, 10, lost, log);
      keep_first_loss(lost, log, 4);

      clear_log("end of test");
      csr_tests::csr_write("PREF_CTRL", prefetch);
    endtask

  endclass

  `TB_TEST(error_lost_banks, errlost_tests::test_error_lost_banks())
