  class random_tests;

    static task test_random(input int lines, input int hot_sets, input int capacity_lines);
      int cycles;
      if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
      random_pool(lines, hot_sets);
      for (int core = 0; core < CORES; core++) begin
        issue_pct[core] = 60;
        snoop_ready_pct[core] = 70;
        grant_ready_pct[core] = 70;
        ack_delay_max[core] = 4;
        capacity[core] = capacity_lines;
      end
      for (int bank = 0; bank < BANKS; bank++)
        memory_knobs(bank, 20 + 10 * bank, 80, 1'b1, 1'b0);
      random_all(1'b1);
      for (int done = 0; done < cycles; done += 8000) begin
        run_cycles(cycles - done < 8000 ? cycles - done : 8000);
        checkpoint();
      end
    endtask

  endclass

  `TB_TEST(random, random_tests::test_random(128, 0, 64))
  `TB_TEST(random_small, random_tests::test_random(160, 2, 24))
