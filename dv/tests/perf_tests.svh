  localparam real PERF_HIT_BYTES_TARGET = 0.85 * 128.0;
  localparam real PERF_R_BUSY_TARGET = 0.85;
  localparam int PERF_HIT_LATENCY_TARGET = 14;
  localparam int PERF_HIT_WINDOW = 20_000;
  localparam int PERF_WAYS = 16;
  localparam int PERF_STREAM_WINDOW = 8_000;
  localparam int PERF_RAMP = 2_000;
  localparam int PERF_MEMORY_LATENCY = 60;
  localparam real PERF_DIRTY_LOW = 0.45;
  localparam real PERF_DIRTY_HIGH = 0.55;
  localparam longint PERF_HIT_TAG = 2000;
  localparam longint PERF_PREFILL_TAG = 3000;
  localparam longint PERF_STREAM_TAG = 4000;
  localparam longint PERF_LATENCY_TAG = 5000;
  localparam longint PERF_MIXED_TAG = 6000;
  localparam longint PERF_ONE_TAG = 7000;
  localparam int PERF_ONE_LINES = 4096;
  localparam int PERF_ONE_RAMP = 500;
  localparam int PERF_ONE_WINDOW = 4000;
  localparam logic [11:0] PERF_PREF_CTRL = 12'h030;

  // stimulus feed
  logic [41:0] perf_pool[CORES][$];
  bit perf_feed_on = 1'b0;
  bit perf_stream_mode = 1'b0;
  int perf_feed_depth = 4;
  int perf_stream_next[CORES];

  // measurement window
  bit perf_window = 1'b0;
  longint perf_cycles;
  longint perf_gnt_beats;
  longint perf_r_beats[BANKS];
  longint perf_ar_count[BANKS];
  longint perf_aw_count[BANKS];
  longint perf_mshr_sum[BANKS];
  int perf_mshr_peak[BANKS];

  // unloaded hit latency
  bit perf_latency_on = 1'b0;
  longint perf_request_cycle[logic [41:0]];
  int perf_latency_count;
  int perf_latency_max;
  longint perf_latency_sum;
  logic [41:0] perf_latency_worst_line;

  function automatic logic [5:0] perf_mshr_busy(input int bank);
    case (bank)
      0: return u_top.gen_bank[0].u_bank.bk_mshr_busy;
      1: return u_top.gen_bank[1].u_bank.bk_mshr_busy;
      2: return u_top.gen_bank[2].u_bank.bk_mshr_busy;
      default: return u_top.gen_bank[3].u_bank.bk_mshr_busy;
    endcase
  endfunction

  always @(posedge clk) begin
    if (perf_window && rst_n) begin
      perf_cycles++;
      for (int core = 0; core < CORES; core++)
        if (core_gnt_valid[core] && core_gnt_ready[core] && core_gnt_has_data[core])
          perf_gnt_beats++;
      for (int bank = 0; bank < BANKS; bank++) begin
        logic [5:0] busy;
        if (m_axi_rvalid[bank] && m_axi_rready[bank]) perf_r_beats[bank]++;
        if (m_axi_arvalid[bank] && m_axi_arready[bank]) perf_ar_count[bank]++;
        if (m_axi_awvalid[bank] && m_axi_awready[bank]) perf_aw_count[bank]++;
        busy = perf_mshr_busy(bank);
        perf_mshr_sum[bank] += longint'(busy);
        if (int'(busy) > perf_mshr_peak[bank]) perf_mshr_peak[bank] = int'(busy);
      end
    end
  end

  // request to first grant beat on core 0
  always @(posedge clk) begin
    if (perf_latency_on && rst_n) begin
      if (core_req_valid[0] && core_req_ready[0] && core_req_opcode[3:0] == OPC_READ_SHARED)
        perf_request_cycle[core_req_addr[47:6]] = cycle_count;
      if (core_gnt_valid[0] && core_gnt_ready[0] && core_gnt_has_data[0] && !core_gnt_last[0] &&
          perf_request_cycle.exists(core_gnt_line[41:0])) begin
        int latency;
        latency = int'(cycle_count - perf_request_cycle[core_gnt_line[41:0]]);
        perf_request_cycle.delete(core_gnt_line[41:0]);
        perf_latency_count++;
        perf_latency_sum += longint'(latency);
        if (latency > perf_latency_max) begin
          perf_latency_max = latency;
          perf_latency_worst_line = core_gnt_line[41:0];
        end
      end
    end
  end

  // line j of a core's stream, spread over every bank and set
  function automatic logic [41:0] perf_stream_line(input int core, input int index);
    int row;
    row = (index / BANKS) * CORES + core;
    return make_line((index + core) % BANKS, row % SETS, PERF_STREAM_TAG + longint'(row) / longint'(SETS),
                     SET_BITS);
  endfunction

  always @(posedge clk) begin
    if (perf_feed_on && rst_n) begin
      for (int core = 0; core < CORES; core++) begin
        while (cmd_queue[core].size() < perf_feed_depth) begin
          logic [41:0] line;
          if (perf_stream_mode) begin
            line = perf_stream_line(core, perf_stream_next[core]);
            perf_stream_next[core]++;
          end else begin
            line = perf_pool[core][$urandom_range(perf_pool[core].size() - 1)];
          end
          push(core, CMD_LOAD, {line, 6'd0});
        end
      end
    end
  end

  class perf_tests;

    static function void perf_clear_window();
      perf_cycles = 0;
      perf_gnt_beats = 0;
      for (int bank = 0; bank < BANKS; bank++) begin
        perf_r_beats[bank] = 0;
        perf_ar_count[bank] = 0;
        perf_aw_count[bank] = 0;
        perf_mshr_sum[bank] = 0;
        perf_mshr_peak[bank] = 0;
      end
      gen_mem[0].u_mem.clear_stats();
      gen_mem[1].u_mem.clear_stats();
      gen_mem[2].u_mem.clear_stats();
      gen_mem[3].u_mem.clear_stats();
    endfunction

    static function void perf_memory_occupancy(input int bank, output real average,
                                               output int peak);
      longint sum;
      longint cycles;
      case (bank)
        0: begin
          sum = gen_mem[0].u_mem.reads_outstanding_sum;
          cycles = gen_mem[0].u_mem.cycles;
          peak = gen_mem[0].u_mem.reads_outstanding_peak;
        end
        1: begin
          sum = gen_mem[1].u_mem.reads_outstanding_sum;
          cycles = gen_mem[1].u_mem.cycles;
          peak = gen_mem[1].u_mem.reads_outstanding_peak;
        end
        2: begin
          sum = gen_mem[2].u_mem.reads_outstanding_sum;
          cycles = gen_mem[2].u_mem.cycles;
          peak = gen_mem[2].u_mem.reads_outstanding_peak;
        end
        default: begin
          sum = gen_mem[3].u_mem.reads_outstanding_sum;
          cycles = gen_mem[3].u_mem.cycles;
          peak = gen_mem[3].u_mem.reads_outstanding_peak;
        end
      endcase
      average = cycles > 0 ? real'(sum) / real'(cycles) : 0.0;
    endfunction

    static function void perf_core_knobs(input int lines_held, input int outstanding);
      for (int core = 0; core < CORES; core++) begin
        capacity[core] = lines_held;
        max_outstanding[core] = outstanding;
        grant_ready_pct[core] = 100;
        snoop_ready_pct[core] = 100;
        ack_delay_max[core] = 0;
      end
    endfunction

    static function void perf_memory_knobs(input int read_latency);
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, read_latency, 100, 1'b0, 1'b0);
    endfunction

    static function void perf_write_latency(input int latency);
      gen_mem[0].u_mem.write_latency = latency;
      gen_mem[1].u_mem.write_latency = latency;
      gen_mem[2].u_mem.write_latency = latency;
      gen_mem[3].u_mem.write_latency = latency;
    endfunction

    // miss phase monitors bound in the banks
    static function void perf_phases_start();
      u_top.gen_bank[0].u_bank.u_yl2_bank_perf.start();
      u_top.gen_bank[1].u_bank.u_yl2_bank_perf.start();
      u_top.gen_bank[2].u_bank.u_yl2_bank_perf.start();
      u_top.gen_bank[3].u_bank.u_yl2_bank_perf.start();
    endfunction

    static function void perf_phases_stop();
      u_top.gen_bank[0].u_bank.u_yl2_bank_perf.stop();
      u_top.gen_bank[1].u_bank.u_yl2_bank_perf.stop();
      u_top.gen_bank[2].u_bank.u_yl2_bank_perf.stop();
      u_top.gen_bank[3].u_bank.u_yl2_bank_perf.stop();
    endfunction

    static function void perf_phases_report();
      u_top.gen_bank[0].u_bank.u_yl2_bank_perf.report();
      u_top.gen_bank[1].u_bank.u_yl2_bank_perf.report();
      u_top.gen_bank[2].u_bank.u_yl2_bank_perf.report();
      u_top.gen_bank[3].u_bank.u_yl2_bank_perf.report();
    endfunction

    static task perf_flush_all();
      for (int core = 0; core < CORES; core++) push(core, CMD_FLUSH, '0);
      wait_idle(64);
    endtask

    // private pools of one core each, so every read is a hit without snoops
    static task test_perf_hit_bandwidth();
      int lines_per_core;
      real bytes_per_cycle;
      longint memory_reads;
      lines_per_core = SETS * 4 < 512 ? SETS * 4 : 512;
      perf_core_knobs(32, 64);
      perf_memory_knobs(20);
      for (int core = 0; core < CORES; core++) begin
        perf_pool[core].delete();
        for (int index = 0; index < lines_per_core; index++) begin
          int row;
          row = core * (lines_per_core / BANKS) + index / BANKS;
          perf_pool[core].push_back(make_line(index % BANKS, row % SETS,
                                              PERF_HIT_TAG + longint'(row) / longint'(SETS), SET_BITS));
        end
        foreach (perf_pool[core][index]) push(core, CMD_LOAD, {perf_pool[core][index], 6'd0});
      end
      perf_flush_all();

      perf_stream_mode = 1'b0;
      perf_feed_on = 1'b1;
      run_cycles(PERF_RAMP);
      perf_clear_window();
      perf_window = 1'b1;
      run_cycles(PERF_HIT_WINDOW);
      perf_window = 1'b0;
      perf_feed_on = 1'b0;

      bytes_per_cycle = real'(perf_gnt_beats * 32) / real'(perf_cycles);
      memory_reads = perf_ar_count[0] + perf_ar_count[1] + perf_ar_count[2] + perf_ar_count[3];
      $display("PERF hit bandwidth: %0.1f bytes per cycle over %0d cycles (target %0.1f), %0d grant beats, %0d memory reads",
               bytes_per_cycle, perf_cycles, PERF_HIT_BYTES_TARGET, perf_gnt_beats, memory_reads);
      for (int core = 0; core < CORES; core++) cmd_queue[core].delete();
      if (bytes_per_cycle < PERF_HIT_BYTES_TARGET)
        finish(1'b0, $sformatf("hit bandwidth %0.1f bytes per cycle below %0.1f", bytes_per_cycle,
                               PERF_HIT_BYTES_TARGET));
      if (memory_reads * 100 > perf_gnt_beats)
        finish(1'b0, $sformatf("%0d memory reads in the window, the stream was not hits",
                               memory_reads));
      wait_idle(64);
    endtask

    // Every way is filled, odd ways by stores, so victims alternate clean and dirty. Loads and
    // stores both insert at the same RRPV and evictions keep it, so each set gives up its prefill
    // ways in way order.
    static task test_perf_stream();
      int failed_banks;
      longint reads;
      longint writes;
      real write_share;
      if (PREF_EN == 0) finish(1'b0, "the stream is measured with the prefetcher built in");
      perf_core_knobs(48, 64);
      perf_memory_knobs(20);
      perf_write_latency(20);
      for (int way = 0; way < PERF_WAYS; way++)
        for (int set = 0; set < SETS; set++)
          for (int bank = 0; bank < BANKS; bank++) begin
            int core;
            logic [47:0] addr;
            core = (set * BANKS + bank + way) % CORES;
            addr = {make_line(bank, set, PERF_PREFILL_TAG + longint'(way), SET_BITS), 6'd0};
            push(core, way % 2 == 1 ? CMD_STORE : CMD_LOAD, addr);
          end
      perf_flush_all();
      $display("PERF stream: prefill of %0d lines done at cycle %0d", SETS * BANKS * PERF_WAYS,
               cycle_count);

      // memory answers reads and writes after 60 cycles and never stalls
      perf_memory_knobs(PERF_MEMORY_LATENCY);
      perf_write_latency(PERF_MEMORY_LATENCY);
      for (int core = 0; core < CORES; core++) perf_stream_next[core] = 0;
      perf_stream_mode = 1'b1;
      perf_feed_on = 1'b1;
      run_cycles(PERF_RAMP);
      perf_clear_window();
      perf_phases_start();
      perf_window = 1'b1;
      run_cycles(PERF_STREAM_WINDOW);
      perf_window = 1'b0;
      perf_phases_stop();
      perf_feed_on = 1'b0;
      perf_stream_mode = 1'b0;

      failed_banks = 0;
      reads = 0;
      writes = 0;
      for (int bank = 0; bank < BANKS; bank++) begin
        real busy;
        real memory_average;
        int memory_peak;
        busy = real'(perf_r_beats[bank]) / real'(perf_cycles);
        perf_memory_occupancy(bank, memory_average, memory_peak);
        $display("PERF stream bank %0d: R busy %0.1f%% (target %0.0f%%), %0d reads, %0d writes, MSHR average %0.1f peak %0d, reads outstanding average %0.1f peak %0d",
                 bank, 100.0 * busy, 100.0 * PERF_R_BUSY_TARGET, perf_ar_count[bank],
                 perf_aw_count[bank], real'(perf_mshr_sum[bank]) / real'(perf_cycles),
                 perf_mshr_peak[bank], memory_average, memory_peak);
        if (busy < PERF_R_BUSY_TARGET) failed_banks++;
        reads += perf_ar_count[bank];
        writes += perf_aw_count[bank];
      end
      perf_phases_report();
      write_share = reads > 0 ? real'(writes) / real'(reads) : 0.0;
      $display("PERF stream: %0d cycles, writebacks %0.1f%% of reads (required %0.0f%% to %0.0f%%)",
               perf_cycles, 100.0 * write_share, 100.0 * PERF_DIRTY_LOW, 100.0 * PERF_DIRTY_HIGH);
      for (int core = 0; core < CORES; core++) cmd_queue[core].delete();
      if (write_share < PERF_DIRTY_LOW || write_share > PERF_DIRTY_HIGH)
        finish(1'b0, $sformatf("writebacks are %0.1f%% of the reads, not half", 100.0 * write_share));
      if (failed_banks > 0)
        finish(1'b0, $sformatf("R busy below %0.0f%% on %0d banks", 100.0 * PERF_R_BUSY_TARGET,
                               failed_banks));
      wait_idle(64);
    endtask

    static task perf_pref_ctrl(input logic [31:0] value);
      logic [31:0] data;
      bit error;
      apb_access(1'b1, PERF_PREF_CTRL, value, 4'hF, 3'd0, data, error);
      if (error) finish(1'b0, "PREF_CTRL write refused");
      apb_access(1'b0, PERF_PREF_CTRL, '0, 4'h0, 3'd0, data, error);
      if (error || (PREF_EN != 0 && data != value))
        finish(1'b0, $sformatf("PREF_CTRL reads %h after a write of %h", data, value));
    endtask

    // Way w of set s is dirty when w + s + s / 8 is odd. Each set gives up its prefill ways in
    // way order, and a core's stream steps eight sets at a time, so its victims alternate clean
    // and dirty and the eight cores at one step of their streams split four and four.
    static task test_perf_stream_mixed(input bit prefetch);
      int failed_banks;
      longint reads;
      longint writes;
      real write_share;
      string name;
      string setting;
      name = prefetch ? "perf_stream_mixed" : "perf_stream_mixed_nopref";
      if (prefetch && PREF_EN == 0) finish(1'b0, "the stream is measured with the prefetcher built in");
      if (!prefetch) perf_pref_ctrl(32'h0);
      perf_core_knobs(48, 64);
      perf_memory_knobs(20);
      perf_write_latency(20);
      for (int way = 0; way < PERF_WAYS; way++)
        for (int set = 0; set < SETS; set++)
          for (int bank = 0; bank < BANKS; bank++) begin
            int core;
            logic [47:0] addr;
            core = (set * BANKS + bank + way) % CORES;
            addr = {make_line(bank, set, PERF_MIXED_TAG + longint'(way), SET_BITS), 6'd0};
            push(core, (way + set + set / 8) % 2 == 1 ? CMD_STORE : CMD_LOAD, addr);
          end
      perf_flush_all();
      setting = prefetch ? "at its reset setting" : "off";
      $display("PERF %s: prefill of %0d lines done at cycle %0d, prefetch %s", name,
               SETS * BANKS * PERF_WAYS, cycle_count, setting);

      perf_memory_knobs(PERF_MEMORY_LATENCY);
      perf_write_latency(PERF_MEMORY_LATENCY);
      for (int core = 0; core < CORES; core++) perf_stream_next[core] = 0;
      perf_stream_mode = 1'b1;
      perf_feed_on = 1'b1;
      run_cycles(PERF_RAMP);
      perf_clear_window();
      perf_phases_start();
      perf_window = 1'b1;
      run_cycles(PERF_STREAM_WINDOW);
      perf_window = 1'b0;
      perf_phases_stop();
      perf_feed_on = 1'b0;
      perf_stream_mode = 1'b0;

      failed_banks = 0;
      reads = 0;
      writes = 0;
      for (int bank = 0; bank < BANKS; bank++) begin
        real busy;
        real memory_average;
        int memory_peak;
        busy = real'(perf_r_beats[bank]) / real'(perf_cycles);
        perf_memory_occupancy(bank, memory_average, memory_peak);
        $display("PERF %s bank %0d: R busy %0.1f%% (target %0.0f%%), %0d reads, %0d writes (%0.1f%%), MSHR average %0.1f peak %0d, reads outstanding average %0.1f peak %0d",
                 name, bank, 100.0 * busy, 100.0 * PERF_R_BUSY_TARGET, perf_ar_count[bank],
                 perf_aw_count[bank],
                 perf_ar_count[bank] > 0 ? 100.0 * real'(perf_aw_count[bank]) / real'(perf_ar_count[bank]) : 0.0,
                 real'(perf_mshr_sum[bank]) / real'(perf_cycles), perf_mshr_peak[bank],
                 memory_average, memory_peak);
        if (busy < PERF_R_BUSY_TARGET) failed_banks++;
        reads += perf_ar_count[bank];
        writes += perf_aw_count[bank];
      end
      perf_phases_report();
      write_share = reads > 0 ? real'(writes) / real'(reads) : 0.0;
      $display("PERF %s: window of %0d cycles after %0d cycles of stream, writebacks %0.1f%% of reads (required %0.0f%% to %0.0f%%)",
               name, perf_cycles, PERF_RAMP, 100.0 * write_share, 100.0 * PERF_DIRTY_LOW,
               100.0 * PERF_DIRTY_HIGH);
      for (int core = 0; core < CORES; core++) cmd_queue[core].delete();
      if (write_share < PERF_DIRTY_LOW || write_share > PERF_DIRTY_HIGH)
        finish(1'b0, $sformatf("writebacks are %0.1f%% of the reads, not half", 100.0 * write_share));
      if (failed_banks > 0)
        finish(1'b0, $sformatf("R busy below %0.0f%% on %0d banks", 100.0 * PERF_R_BUSY_TARGET,
                               failed_banks));
      wait_idle(64);
    endtask

    // Core 0 reads contiguous lines that every bank holds. No figure is required, so only the
    // data (by the reference model) and the absence of misses are checked.
    // With 32 lines held every read also sends an EvictClean, whose grant takes a cycle of the
    // grant channel. +lines_held=4096 leaves the evictions out.
    static task test_perf_read_one_core();
      int lines;
      int lines_held;
      real bytes_per_cycle;
      longint memory_reads;
      lines = SETS * BANKS * 2 < PERF_ONE_LINES ? SETS * BANKS * 2 : PERF_ONE_LINES;
      if (!$value$plusargs("lines_held=%d", lines_held)) lines_held = 32;
      perf_core_knobs(lines_held, 64);
      perf_memory_knobs(20);
      for (int index = 0; index < lines; index++)
        push(index % CORES, CMD_LOAD, address(index % BANKS, (index / BANKS) % SETS,
                                              PERF_ONE_TAG + longint'(index) / longint'(BANKS * SETS), 0));
      perf_flush_all();

      for (int index = 0; index < lines; index++)
        push(0, CMD_LOAD, address(index % BANKS, (index / BANKS) % SETS,
                                  PERF_ONE_TAG + longint'(index) / longint'(BANKS * SETS), index % 8));
      run_cycles(PERF_ONE_RAMP);
      perf_clear_window();
      perf_window = 1'b1;
      run_cycles(PERF_ONE_WINDOW);
      perf_window = 1'b0;

      bytes_per_cycle = real'(perf_gnt_beats * 32) / real'(perf_cycles);
      memory_reads = perf_ar_count[0] + perf_ar_count[1] + perf_ar_count[2] + perf_ar_count[3];
      $display("PERF read one core: %0.1f bytes per cycle over %0d cycles (no target), %0d grant beats, %0d memory reads, %0d of %0d loads left",
               bytes_per_cycle, perf_cycles, perf_gnt_beats, memory_reads, cmd_queue[0].size(),
               lines);
      if (cmd_queue[0].size() == 0)
        finish(1'b0, "the stream ended inside the window");
      cmd_queue[0].delete();
      if (memory_reads * 100 > perf_gnt_beats)
        finish(1'b0, $sformatf("%0d memory reads in the window, the stream was not hits",
                               memory_reads));
      wait_idle(64);
    endtask

    // one request at a time into an idle block
    static task test_perf_hit_latency();
      logic [47:0] lines[16];
      perf_core_knobs(64, 8);
      perf_memory_knobs(20);
      for (int index = 0; index < 16; index++) begin
        lines[index] = address(index % BANKS, (index * 37 + 5) % SETS, PERF_LATENCY_TAG + longint'(index), 0);
        push(1, CMD_LOAD, lines[index]);
      end
      push(1, CMD_FLUSH, '0);
      wait_idle(64);

      perf_latency_count = 0;
      perf_latency_max = 0;
      perf_latency_sum = 0;
      perf_request_cycle.delete();
      perf_latency_on = 1'b1;
      for (int index = 0; index < 16; index++) begin
        push(0, CMD_LOAD, lines[index]);
        wait_idle(32);
      end
      perf_latency_on = 1'b0;

      $display("PERF hit latency: worst %0d cycles (line %h), average %0.1f over %0d hits (target %0d)",
               perf_latency_max, perf_latency_worst_line,
               perf_latency_count > 0 ? real'(perf_latency_sum) / real'(perf_latency_count) : 0.0,
               perf_latency_count, PERF_HIT_LATENCY_TARGET);
      if (perf_latency_count != 16)
        finish(1'b0, $sformatf("%0d of 16 hit latencies measured", perf_latency_count));
      if (perf_latency_max > PERF_HIT_LATENCY_TARGET)
        finish(1'b0, $sformatf("hit latency %0d cycles above %0d", perf_latency_max,
                               PERF_HIT_LATENCY_TARGET));
    endtask

  endclass

  `TB_TEST(perf_hit_bandwidth, perf_tests::test_perf_hit_bandwidth())
  `TB_TEST(perf_stream, perf_tests::test_perf_stream())
  `TB_TEST(perf_hit_latency, perf_tests::test_perf_hit_latency())
  `TB_TEST(perf_stream_mixed, perf_tests::test_perf_stream_mixed(1'b1))
  `TB_TEST(perf_stream_mixed_nopref, perf_tests::test_perf_stream_mixed(1'b0))
  `TB_TEST(perf_read_one_core, perf_tests::test_perf_read_one_core())
