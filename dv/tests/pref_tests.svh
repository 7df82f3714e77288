  // registers and events
  localparam int PREF_REG_CTRL = 'h030;
  localparam int PREF_REG_COUNTER_CLEAR = 'h090;
  localparam int PREF_REG_COUNTERS = 'h200;
  localparam int PREF_EV_MISS = 1;
  localparam int PREF_EV_ISSUED = 7;
  localparam int PREF_EV_DROPPED = 8;

  localparam int PREF_STRIDE_LOADS = 256;
  localparam int PREF_STRIDE_LINES = 2;
  localparam int PREF_STREAM_LINES = 256;
  localparam int PREF_REGIONS = 24;
  localparam int PREF_ROUNDS = 5;
  localparam int PREF_ROUND_CYCLES = 4000;

  // memory reads seen at the ports
  bit pref_watch = 1'b0;
  longint pref_reads[BANKS];

  always @(posedge clk) begin
    if (pref_watch && rst_n)
      for (int bank = 0; bank < BANKS; bank++)
        if (m_axi_arvalid[bank] && m_axi_arready[bank]) pref_reads[bank]++;
  end

  // strided streams of cores 4 to 7 over the lines that cores 0 to 3 use at random
  bit pref_feed_on = 1'b0;
  int pref_stream_region[CORES];
  int pref_stream_offset[CORES];
  int pref_stream_stride[CORES];
  int pref_stream_left[CORES];

  function automatic logic [41:0] pref_region_line(input int region, input int offset);
    return 42'((48'h6000_0000 + 48'h2_0000 * 48'(region)) >> 6) + 42'(offset);
  endfunction

  always @(posedge clk) begin
    if (pref_feed_on && rst_n) begin
      for (int core = CORES / 2; core < CORES; core++) begin
        while (cmd_queue[core].size() < 4) begin
          int next;
          int roll;
          next = pref_stream_offset[core] + pref_stream_stride[core];
          if (pref_stream_left[core] == 0 || next < 0 || next > 63) begin
            int strides[6];
            strides = '{1, 2, 3, -1, -2, 4};
            pref_stream_region[core] = int'($urandom_range(PREF_REGIONS - 1));
            pref_stream_stride[core] = strides[$urandom_range(5)];
            pref_stream_offset[core] = pref_stream_stride[core] > 0 ? int'($urandom_range(15)) :
                48 + int'($urandom_range(15));
            pref_stream_left[core] = 8 + int'($urandom_range(32));
            next = pref_stream_offset[core];
          end
          pref_stream_offset[core] = next;
          pref_stream_left[core]--;
          roll = int'($urandom_range(99));
          push(core, roll < 75 ? CMD_LOAD : (roll < 95 ? CMD_STORE : CMD_EVICT),
               {pref_region_line(pref_stream_region[core], next), 3'($urandom_range(7)), 3'd0});
        end
      end
    end
  end

  class pref_tests;

    // PREF_CTRL fields
    static function logic [31:0] pref_ctrl(input bit enable, input int degree,
                                           input int threshold);
      return {18'd0, 6'(threshold), 4'(degree), 3'd0, enable};
    endfunction

    static task pref_reg_write(input int offset, input logic [31:0] value);
      bit error;
      u_apb.write(12'(offset), value, error);
      if (error || u_apb.last_timeout)
        yl2_ref_fail(-1, 0, $sformatf("APB write of %h to %03h failed", value, offset));
    endtask

    static task pref_counter(input int bank, input int event_index, output longint value);
      logic [31:0] low;
      logic [31:0] high;
      bit error;
      u_apb.read(12'(PREF_REG_COUNTERS + 'h80 * bank + 8 * event_index), low, error);
      u_apb.read(12'(PREF_REG_COUNTERS + 'h80 * bank + 8 * event_index + 4), high, error);
      value = longint'({high[15:0], low});
    endtask

    // counters summed over the banks
    static task pref_totals(output longint misses, output longint issued, output longint dropped);
      misses = 0;
      issued = 0;
      dropped = 0;
      for (int bank = 0; bank < BANKS; bank++) begin
        longint value;
        pref_counter(bank, PREF_EV_MISS, value);
        misses += value;
        pref_counter(bank, PREF_EV_ISSUED, value);
        issued += value;
        pref_counter(bank, PREF_EV_DROPPED, value);
        dropped += value;
      end
    endtask

    static task pref_clear();
      pref_reg_write(PREF_REG_COUNTER_CLEAR, 32'h1);
      for (int bank = 0; bank < BANKS; bank++) pref_reads[bank] = 0;
    endtask

    static function longint pref_read_total();
      return pref_reads[0] + pref_reads[1] + pref_reads[2] + pref_reads[3];
    endfunction

    static task pref_begin();
      run_cycles(SETS + 16);
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 60, 100, 1'b0, 1'b0);
      pref_watch = 1'b1;
    endtask

    // One load at a time, so that a prefetch can arrive before the demand for its line. Demand
    // misses are the misses less the prefetches issued, both from the event counters.
    static task test_pref_stride();
      longint misses[2];
      longint issued[2];
      longint dropped[2];
      longint reads[2];
      longint cycles[2];
      int loads;
      if (!$value$plusargs("loads=%d", loads)) loads = PREF_STRIDE_LOADS;
      pref_begin();
      max_outstanding[0] = 1;
      capacity[0] = 2 * loads;
      for (int half = 0; half < 2; half++) begin
        longint start;
        pref_reg_write(PREF_REG_CTRL, pref_ctrl(half == 1, 2, 24));
        pref_clear();
        start = cycle_count;
        for (int index = 0; index < loads; index++)
          push(0, CMD_LOAD, 48'h1000_0000 * 48'(half + 1) + 48'(64 * PREF_STRIDE_LINES * index));
        wait_idle(64);
        cycles[half] = cycle_count - start;
        pref_totals(misses[half], issued[half], dropped[half]);
        reads[half] = pref_read_total();
      end
      max_outstanding[0] = 8;
      capacity[0] = 64;

      $display("PREF stride: %0d loads at +%0d lines, demand misses %0d with the prefetcher off and %0d on",
               loads, PREF_STRIDE_LINES, misses[0] - issued[0], misses[1] - issued[1]);
      for (int half = 0; half < 2; half++)
        $display("PREF stride %s: %0d misses, %0d prefetches issued, %0d dropped, %0d memory reads, %0d cycles",
                 half == 0 ? "off" : "on", misses[half], issued[half], dropped[half], reads[half],
                 cycles[half]);
      if (misses[0] != longint'(loads) || issued[0] != 0 || dropped[0] != 0)
        yl2_ref_fail(0, 0, $sformatf("prefetcher off: %0d misses, %0d issued, %0d dropped", misses[0],
                                     issued[0], dropped[0]));
      if (issued[1] == 0) yl2_ref_fail(0, 0, "prefetcher on: no prefetch issued");
      if (misses[1] - issued[1] >= misses[0] - issued[0])
        yl2_ref_fail(0, 0, $sformatf("demand misses %0d with the prefetcher on, %0d off",
                                     misses[1] - issued[1], misses[0] - issued[0]));
      for (int half = 0; half < 2; half++)
        if (reads[half] != misses[half])
          yl2_ref_fail(0, 0, $sformatf("%0d memory reads at the ports, %0d misses counted",
                                       reads[half], misses[half]));
    endtask

    // Sequential streams from every core, about 16 demand misses in flight per bank. The observable
    // is event 7: at threshold 0 every bank is at or above the threshold, so no prefetch may be
    // issued and every one that leaves its queue is dropped and counted (event 8). Threshold 4 must
    // issue fewer than an unthrottled run.
    static task test_pref_throttle();
      int thresholds[3];
      longint issued[3];
      longint dropped[3];
      longint misses[3];
      thresholds[0] = 63;
      thresholds[1] = 0;
      thresholds[2] = 4;
      pref_begin();
      for (int phase = 0; phase < 3; phase++) begin
        pref_reg_write(PREF_REG_CTRL, pref_ctrl(1'b1, 4, thresholds[phase]));
        pref_clear();
        for (int index = 0; index < PREF_STREAM_LINES; index++)
          for (int core = 0; core < CORES; core++)
            push(core, CMD_LOAD, 48'h4000_0000 + 48'h100_0000 * 48'(phase) + 48'h10_0000 * 48'(core) +
                 48'(64 * index));
        wait_idle(64);
        pref_totals(misses[phase], issued[phase], dropped[phase]);
        $display("PREF throttle %0d: %0d misses, %0d prefetches issued, %0d dropped",
                 thresholds[phase], misses[phase], issued[phase], dropped[phase]);
      end
      if (issued[0] == 0) yl2_ref_fail(-1, 0, "unthrottled run issued no prefetch");
      if (issued[1] != 0 || dropped[1] == 0)
        yl2_ref_fail(-1, 0, $sformatf("threshold 0: %0d prefetches issued, %0d dropped", issued[1],
                                      dropped[1]));
      if (issued[2] >= issued[0])
        yl2_ref_fail(-1, 0, $sformatf("threshold 4 issued %0d prefetches, unthrottled %0d",
                                      issued[2], issued[0]));
    endtask

    static task test_pref_random();
      longint misses;
      longint issued;
      longint dropped;
      pref_begin();
      pref_reg_write(PREF_REG_CTRL, pref_ctrl(1'b1, 4, 24));
      pref_clear();
      for (int index = 0; index < 256; index++)
        pool.push_back(pref_region_line(int'($urandom_range(PREF_REGIONS - 1)),
                                        int'($urandom_range(63))));
      for (int core = 0; core < CORES; core++) begin
        snoop_ready_pct[core] = 80;
        grant_ready_pct[core] = 80;
        ack_delay_max[core] = 4;
        pref_stream_left[core] = 0;
      end
      for (int round = 0; round < PREF_ROUNDS; round++) begin
        for (int core = 0; core < CORES / 2; core++) random_on[core] = 1'b1;
        pref_feed_on = 1'b1;
        run_cycles(PREF_ROUND_CYCLES);
        pref_feed_on = 1'b0;
        random_all(1'b0);
        wait_idle(32);
        check_inclusion("prefetch random");
      end
      pref_totals(misses, issued, dropped);
      $display("PREF random: %0d misses, %0d prefetches issued, %0d dropped", misses, issued,
               dropped);
      if (issued == 0) yl2_ref_fail(-1, 0, "random run with strided streams issued no prefetch");
    endtask

  endclass

  `TB_TEST(pref_stride, pref_tests::test_pref_stride())
  `TB_TEST(pref_throttle, pref_tests::test_pref_throttle())
  `TB_TEST(pref_random, pref_tests::test_pref_random())
