  typedef class csr_tests;
  typedef class error_tests;
  typedef class io_tests;

  localparam int RANDOM_CHUNK = 8000;
  localparam int RANDOM_ATOMIC_BINS = 18;
  localparam int RANDOM_EVENT_WRITEBACK = 3;
  localparam int RANDOM_EVENT_BACK_INVALIDATE = 5;
  localparam int RANDOM_EVENT_PREFETCH = 7;
  localparam int RANDOM_EVENT_PREFETCH_DROPPED = 8;
  localparam int RANDOM_EVENT_DATA_CORRECTED = 13;
  localparam int RANDOM_EVENT_DATA_POISONED = 14;
  localparam int RANDOM_SCRUB_SETS = 24;
  localparam int RANDOM_WORD_BITS = 39;
  localparam int RANDOM_FLIP_WAIT = 400;
  localparam int RANDOM_MNT_CLEAN = 1;
  localparam int RANDOM_MNT_INVALIDATE = 2;
  localparam int RANDOM_MNT_CLEAN_INVALIDATE = 3;

  // knobs
  bit random_reach = 1'b0;
  int random_hot_lines = 0;
  int random_hot_sets = 1;
  int random_stride = 0;
  int random_write_full = 0;
  int random_error_share = 0;
  bit random_mem_errors = 1'b0;
  bit random_ecc = 1'b0;
  bit random_wide = 1'b0;
  bit random_pref_ctrl = 1'b0;
  int random_scrub_interval = 0;
  int random_maint_gap = 0;

  // counts at the ports
  longint random_full_writes = 0;
  longint random_partial_writes = 0;
  longint random_atomics[RANDOM_ATOMIC_BINS];
  longint random_read_errors = 0;
  longint random_write_errors = 0;
  logic [41:0] random_line_ones = '0;
  logic [41:0] random_line_zeros = '0;
  bit random_write_first[CORES];

  // counts of the test's own actions
  int random_ruser_lines = 0;
  int random_response_lines = 0;
  int random_error_cleans = 0;
  int random_single_flips = 0;
  int random_double_flips = 0;
  int random_scrub_flips = 0;
  longint random_scrub_corrected = 0;
  int random_maint_address = 0;
  int random_maint_setway = 0;
  int random_maint_invalidate = 0;
  int random_pref_writes = 0;
  bit random_flipped[logic [41:0]];

  // EvictDirty data of the line a double flip is made in
  logic [41:0] random_flip_line = '0;
  bit random_flip_watch = 1'b0;
  bit random_flip_seen = 1'b0;
  logic [511:0] random_flip_data = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < CORES; core++) begin
        logic [3:0] opcode;
        if (!(core_req_valid[core] && core_req_ready[core])) continue;
        opcode = core_req_opcode[core*4+:4];
        random_line_ones |= core_req_addr[core*48+6+:42];
        random_line_zeros |= ~core_req_addr[core*48+6+:42];
        if (opcode == OPC_WRITE_UNCACHED) begin
          if (!core_req_last[core]) random_write_first[core] = &core_req_mask[core*32+:32];
          else if (core_req_two_beats[core] && random_write_first[core] &&
                   &core_req_mask[core*32+:32])
            random_full_writes++;
          else random_partial_writes++;
        end
        if (opcode == OPC_ATOMIC && core_req_amo_op[core*4+:4] < 4'd9)
          random_atomics[2*core_req_amo_op[core*4+:4]+core_req_amo_size[core]]++;
        if (random_flip_watch && opcode == OPC_EVICT_DIRTY &&
            core_req_addr[core*48+6+:42] == random_flip_line) begin
          random_flip_data[256*int'(core_req_last[core])+:256] = core_req_data[core*256+:256];
          if (core_req_last[core]) random_flip_seen = 1'b1;
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (m_axi_rvalid[bank] && m_axi_rready[bank] &&
            (m_axi_rresp[bank*2+:2] != 2'b00 || m_axi_ruser[bank]))
          random_read_errors++;
        if (m_axi_bvalid[bank] && m_axi_bready[bank] && m_axi_bresp[bank*2+:2] != 2'b00)
          random_write_errors++;
      end
    end
  end

  class random_tests;

    static function int plus(input string name, input int otherwise);
      int value;
      if ($value$plusargs({name, "=%d"}, value)) return value;
      return otherwise;
    endfunction

    // the presets of +reach, each replaced by its own plusarg
    static function void knobs(input int hot_lines);
      random_reach = $test$plusargs("reach");
      random_hot_lines = plus("hot_lines", random_reach ? hot_lines : 0);
      random_hot_sets = plus("hot_sets", 1);
      random_stride = plus("stride_pct", random_reach ? 10 : 0);
      random_write_full = plus("write_full_pct", random_reach ? 30 : 0);
      random_error_share = plus("error_pct", random_reach ? 5 : 0);
      random_mem_errors = plus("mem_errors", int'(random_reach)) != 0;
      random_ecc = plus("ecc", int'(random_reach)) != 0;
      random_wide = plus("wide_tags", int'(random_reach)) != 0;
      random_pref_ctrl = plus("pref_ctrl", int'(random_reach)) != 0;
      random_scrub_interval = plus("scrub_interval", random_reach ? 64 : 0);
      random_maint_gap = plus("maint_gap", random_reach ? 400 : 0);
      if (random_hot_sets < 1) random_hot_sets = 1;
      pool_wide = random_wide;
    endfunction

    static function bit any_on();
      return random_hot_lines > 0 || random_stride > 0 || random_write_full > 0 ||
          random_error_share > 0 || random_mem_errors || random_ecc || random_wide ||
          random_pref_ctrl || random_scrub_interval > 0 || random_maint_gap > 0;
    endfunction

    static function bit pauses_on();
      return random_mem_errors || random_ecc || random_scrub_interval > 0 ||
          (random_pref_ctrl && PREF_EN != 0);
    endfunction

    static function void error_write_line(input logic [41:0] line, input bit error);
      case (int'(line[1:0]))
        0: gen_mem[0].u_mem.error_line(line, error);
        1: gen_mem[1].u_mem.error_line(line, error);
        2: gen_mem[2].u_mem.error_line(line, error);
        default: gen_mem[3].u_mem.error_line(line, error);
      endcase
    endfunction

    static function void add_error_line(input logic [41:0] line);
      error_pool.push_back(line);
      error_lines[line] = 1'b1;
    endfunction

    static function logic [41:0] fresh_line();
      return unique_line(int'($urandom_range(BANKS - 1)), int'($urandom_range(SETS - 1)));
    endfunction

    static task program_prefetch();
      logic [31:0] value;
      value = 32'h1 | (32'($urandom_range(9, 1)) << 4) | (32'($urandom_range(40, 4)) << 8);
      csr_tests::csr_write("PREF_CTRL", value);
      random_pref_writes++;
    endtask

    static task setup(input bit io);
      for (int core = 0; core < CORES; core++) begin
        load_pct[core] = plus("load_pct", load_pct[core]);
        store_pct[core] = plus("store_pct", store_pct[core]);
        evict_pct[core] = plus("evict_pct", evict_pct[core]);
        read_uncached_pct[core] = plus("read_uncached_pct", read_uncached_pct[core]);
        write_uncached_pct[core] = plus("write_uncached_pct", write_uncached_pct[core]);
        atomic_pct[core] = plus("atomic_pct", atomic_pct[core]);
        write_full_pct[core] = random_write_full;
        stride_pct[core] = random_stride;
        error_pct[core] = random_error_share;
      end
      if (random_hot_lines > 0) hot_pool(random_hot_lines, random_hot_sets);
      if (io) u_io.take_plusargs();
      if (random_pref_ctrl && PREF_EN != 0) program_prefetch();
      if (random_scrub_interval > 0) begin
        csr_tests::csr_write("SCRUB_INTERVAL", 32'(random_scrub_interval));
        csr_tests::csr_write("SCRUB_CTRL", 32'h1);
      end
    endtask

    // maintenance

    static task maint_op(input bit io);
      logic [41:0] line;
      logic [47:0] addr;
      int choice;
      line = pool[$urandom_range(pool.size() - 1)];
      addr = {line, 6'd0};
      choice = int'($urandom_range(9));
      case (choice)
        0, 1, 2: begin
          int operation;
          string what;
          operation = choice == 2 ? RANDOM_MNT_CLEAN_INVALIDATE : RANDOM_MNT_CLEAN;
          what = $sformatf("%s by address under traffic", csr_tests::csr_mnt_op_name(operation));
          csr_tests::csr_mnt_address(operation, addr, what);
          // An I/O write in flight may be performed after the operation, which the window does
          // not model, so memory is compared only without the I/O port.
          if (!io)
            yl2_ref_window_final(longint'(line), csr_tests::csr_memory_data(addr),
                                 csr_tests::csr_memory_poison(addr), csr_mnt_start, what);
          random_maint_address++;
        end
        3, 4, 5, 6, 7: begin
          int operation;
          operation = choice < 6 ? RANDOM_MNT_CLEAN : RANDOM_MNT_CLEAN_INVALIDATE;
          csr_tests::csr_mnt_setway(operation, int'(line[1:0]), int'((line >> 2) & 42'(SETS - 1)),
                                    int'($urandom_range(15)), "by set and way under traffic");
          random_maint_setway++;
        end
        default: begin
          logic [511:0] old_data;
          logic [1:0] old_poison;
          logic [511:0] after;
          logic [1:0] after_poison;
          int core;
          bit reached;
          core = int'($urandom_range(CORES - 1));
          line = fresh_line();
          addr = {line, 3'd3, 3'd0};
          push(core, CMD_STORE, addr);
          csr_tests::csr_mnt_wait_state(core, addr, ST_M, 5000, reached);
          if (!reached) begin
            $display("RANDOM note: line %h left core %0d before it was seen modified", addr, core);
            return;
          end
          memory_line(line, old_data, old_poison);
          csr_tests::csr_mnt_address(RANDOM_MNT_INVALIDATE, addr, "invalidate under traffic");
          memory_line(line, after, after_poison);
          if (after != old_data || after_poison != old_poison)
            yl2_ref_fail(-1, longint'(addr), "memory changed by an invalidate under traffic");
          for (int other = 0; other < CORES; other++)
            if (yl2_ref_l1_state(other, longint'(line)) != ST_I)
              yl2_ref_fail(other, longint'(addr), "line held after an invalidate under traffic");
          yl2_ref_set_line(longint'(line), old_data, int'(old_poison));
          push((core + 3) % CORES, CMD_READ_UNCACHED, addr);
          random_maint_invalidate++;
        end
      endcase
    endtask

    static task maintain(input int cycles, input bit io);
      longint stop;
      stop = cycle_count + longint'(cycles);
      while (cycle_count < stop) begin
        longint gap;
        maint_op(io);
        gap = longint'($urandom_range(random_maint_gap));
        if (cycle_count + gap > stop) gap = stop - cycle_count;
        if (gap > 0) run_cycles(int'(gap));
      end
    endtask

    // memory errors, at an idle point

    // ruser on a line no one has read, so memory holds the poison for every later read
    static task poison_in_memory();
      logic [41:0] line;
      int beats;
      line  = fresh_line();
      beats = int'($urandom_range(3, 1));
      for (int beat = 0; beat < 2; beat++)
        if (beats[beat]) error_tests::err_poke_beat({line, 1'(beat), 5'd0}, 1'b1);
      yl2_ref_poison_beats(longint'(line), beats);
      add_error_line(line);
      random_ruser_lines++;
    endtask

    // A fill answered with SLVERR or DECERR poisons the L2 copy alone, so the line is stored to
    // at once and the poison reaches memory with its write-back.
    static task response_error_fill();
      logic [41:0] line;
      int core;
      line = fresh_line();
      core = int'($urandom_range(CORES - 1));
      error_tests::err_read_errors(int'(line[1:0]), 100);
      yl2_ref_poison_beats(longint'(line), 3);
      push(core, CMD_STORE, {line, 3'($urandom_range(7)), 3'd0});
      wait_core(core);
      wait_idle(16);
      error_tests::err_read_errors(int'(line[1:0]), 0);
      add_error_line(line);
      random_response_lines++;
    endtask

    // The data memory keeps after an SLVERR write is not stated, so the line is written whole
    // by a core before anything can read it from memory again.
    static task write_error_clean();
      logic [41:0] line;
      int core;
      int way;
      logic [DIR_BITS-1:0] dir;
      line = fresh_line();
      core = int'($urandom_range(CORES - 1));
      push(core, CMD_STORE, {line, 3'($urandom_range(7)), 3'd0});
      push(core, CMD_EVICT, {line, 6'd0});
      wait_core(core);
      wait_idle(20);
      if (!dir_lookup(line, way, dir) || !dir[2]) begin
        $display("RANDOM note: line %h not dirty in the L2 before the write error", {line, 6'd0});
        return;
      end
      error_write_line(line, 1'b1);
      csr_tests::csr_mnt_address(RANDOM_MNT_CLEAN, {line, 6'd0}, "clean of a line with a write error");
      error_write_line(line, 1'b0);
      push_write((core + 1) % CORES, {line, 6'd0}, '1, 1'b1);
      wait_core((core + 1) % CORES);
      wait_idle(16);
      random_error_cleans++;
    endtask

    // data ECC, at an idle point

    static task single_flips(input int count);
      for (int tries = 0; tries < 8 * count && count > 0; tries++) begin
        logic [41:0] line;
        int way;
        logic [DIR_BITS-1:0] dir;
        line = pool[$urandom_range(pool.size() - 1)];
        if (random_flipped.exists(line) || error_lines.exists(line) || !dir_lookup(line, way, dir))
          continue;
        error_tests::err_flip_data({line, 6'd0}, int'($urandom_range(1)), int'($urandom_range(7)),
                                   int'($urandom_range(RANDOM_WORD_BITS - 1)));
        random_flipped[line] = 1'b1;
        random_single_flips++;
        count--;
      end
    endtask

    // two bits of one word in a dirty line that no L1 holds, so the poison is written back
    static task double_flip();
      logic [41:0] line;
      int core;
      int way;
      int beat;
      int word;
      int first;
      logic [DIR_BITS-1:0] dir;
      line = fresh_line();
      core = int'($urandom_range(CORES - 1));
      random_flip_line = line;
      random_flip_seen = 1'b0;
      random_flip_watch = 1'b1;
      push(core, CMD_STORE, {line, 3'($urandom_range(7)), 3'd0});
      push(core, CMD_EVICT, {line, 6'd0});
      wait_core(core);
      wait_idle(20);
      random_flip_watch = 1'b0;
      if (!dir_lookup(line, way, dir) || !dir[2] || dir[10:3] != '0) begin
        $display("RANDOM note: line %h not dirty and unshared in the L2 before the double flip",
                 {line, 6'd0});
        return;
      end
      if (!random_flip_seen) begin
        $display("RANDOM note: no EvictDirty of line %h seen before the double flip",
                 {line, 6'd0});
        return;
      end

      // The EvictDirty's array write can still be queued behind patrol scrub reads of its
      // sub-bank when the ports have gone quiet, and it would overwrite the flipped word, so the
      // flip waits until the array holds the evicted data.
      for (int waited = 0; data_line(line, way) != random_flip_data; waited++) begin
        if (waited == RANDOM_FLIP_WAIT) begin
          yl2_ref_fail(-1, longint'({line, 6'd0}), $sformatf(
                       "array copy differs from the EvictDirty data %0d cycles after idle",
                       RANDOM_FLIP_WAIT));
          return;
        end
        @(posedge clk);
      end

      beat  = int'($urandom_range(1));
      word  = int'($urandom_range(7));
      first = int'($urandom_range(RANDOM_WORD_BITS - 1));
      error_tests::err_flip_data({line, 6'd0}, beat, word, first);
      error_tests::err_flip_data({line, 6'd0}, beat, word,
                                 (first + 1 + int'($urandom_range(RANDOM_WORD_BITS - 2))) %
                                 RANDOM_WORD_BITS);
      yl2_ref_poison_beats(longint'(line), 1 << beat);
      add_error_line(line);
      random_flipped[line] = 1'b1;
      random_double_flips++;
    endtask

    // Only the patrol scrub reads the data array while every port is idle, so the corrected
    // beats counted in the window are its own.
    static task scrub_window();
      longint earlier;
      longint later;
      for (int bank = 0; bank < BANKS; bank++)
        for (int set = 0; set < SETS; set++) begin
          logic [2047:0] tags;
          tags = tag_row(bank, set);
          for (int way = 0; way < 16; way++) begin
            logic [63:0] word;
            logic [41:0] line;
            word = 64'(tags >> (way * tag_word_bits));
            if (!word[TAG_BITS]) continue;
            line = make_line(bank, set, longint'(word[TAG_BITS-1:0]), SET_BITS);
            if (random_flipped.exists(line) || error_lines.exists(line)) continue;
            error_tests::err_flip_data({line, 6'd0}, int'($urandom_range(1)),
                                       int'($urandom_range(7)),
                                       int'($urandom_range(RANDOM_WORD_BITS - 1)));
            random_flipped[line] = 1'b1;
            random_scrub_flips++;
            break;
          end
        end
      count_all(RANDOM_EVENT_DATA_CORRECTED, earlier);
      run_cycles(RANDOM_SCRUB_SETS * random_scrub_interval);
      count_all(RANDOM_EVENT_DATA_CORRECTED, later);
      random_scrub_corrected += later - earlier;
    endtask

    static task count_all(input int event_index, output longint total);
      total = 0;
      for (int bank = 0; bank < BANKS; bank++) begin
        longint value;
        csr_tests::csr_counter(bank, event_index, value);
        total += value;
      end
    endtask

    static task pause_point(input bit io);
      bit io_on;
      io_on = u_io.random_on;
      u_io.random_on = 1'b0;
      random_all(1'b0);
      if (io) io_tests::io_wait(32);
      else wait_idle(32);
      check_inclusion("idle point");
      if (random_mem_errors) begin
        poison_in_memory();
        response_error_fill();
        write_error_clean();
      end
      if (random_ecc) begin
        single_flips(6);
        double_flip();
      end
      if (random_scrub_interval > 0) scrub_window();
      if (random_pref_ctrl && PREF_EN != 0) program_prefetch();
      wait_idle(16);
      random_all(1'b1);
      u_io.random_on = io_on;
    endtask

    static task traffic(input int cycles, input bit io);
      for (int done = 0; done < cycles; done += RANDOM_CHUNK) begin
        int chunk;
        chunk = cycles - done < RANDOM_CHUNK ? cycles - done : RANDOM_CHUNK;
        if (random_maint_gap > 0) maintain(chunk, io);
        else run_cycles(chunk);
        if (pauses_on()) pause_point(io);
        else if (io) io_tests::io_checkpoint();
        else checkpoint();
      end
    endtask

    static function void expect_reached(input bit on, input longint count, input string what);
      if (on && count == 0)
        yl2_ref_fail(-1, 0, $sformatf("random stimulus with %s on reached nothing", what));
    endfunction

    static task report();
      longint writebacks;
      longint back_invalidations;
      longint prefetches;
      longint dropped;
      longint corrected;
      longint poisoned;
      int atomic_bins;
      int address_bits;
      if (!any_on()) return;
      count_all(RANDOM_EVENT_WRITEBACK, writebacks);
      count_all(RANDOM_EVENT_BACK_INVALIDATE, back_invalidations);
      count_all(RANDOM_EVENT_PREFETCH, prefetches);
      count_all(RANDOM_EVENT_PREFETCH_DROPPED, dropped);
      count_all(RANDOM_EVENT_DATA_CORRECTED, corrected);
      count_all(RANDOM_EVENT_DATA_POISONED, poisoned);
      atomic_bins = 0;
      foreach (random_atomics[bin]) if (random_atomics[bin] != 0) atomic_bins++;
      address_bits = $countones(random_line_ones & random_line_zeros);

      $display("REACH pool %0d lines, %0d hot lines in %0d sets per bank, %0d error lines",
               pool.size(), random_hot_lines, random_hot_sets, error_pool.size());
      $display("REACH back-invalidations %0d, writebacks %0d (bank counters)", back_invalidations,
               writebacks);
      $display("REACH stride accesses %0d, prefetches issued %0d, dropped %0d, PREF_CTRL writes %0d",
               stream_loads, prefetches, dropped, random_pref_writes);
      $display("REACH WriteUncached full-line %0d, partial %0d", random_full_writes,
               random_partial_writes);
      $display("REACH Atomic operation and size bins %0d of %0d", atomic_bins, RANDOM_ATOMIC_BINS);
      foreach (random_atomics[bin])
        $display("REACH   Atomic op %0d %0d-bit: %0d", bin / 2, bin % 2 == 1 ? 64 : 32, random_atomics[bin]);
      $display("REACH memory R beats with an error %0d, B with an error %0d", random_read_errors,
               random_write_errors);
      $display("REACH lines poisoned in memory %0d, fills with a response error %0d, error cleans %0d",
               random_ruser_lines, random_response_lines, random_error_cleans);
      $display("REACH data ECC single flips %0d, double flips %0d, corrected beats %0d, poisoned beats %0d",
               random_single_flips, random_double_flips, corrected, poisoned);
      $display("REACH scrub flips %0d, corrected in idle windows %0d", random_scrub_flips,
               random_scrub_corrected);
      $display("REACH maintenance by address %0d, by set and way %0d, invalidates %0d",
               random_maint_address, random_maint_setway, random_maint_invalidate);
      $display("REACH line address bits toggled %0d of 42", address_bits);

      expect_reached(random_hot_lines > 0, back_invalidations, "hot sets (back-invalidations)");
      expect_reached(random_stride > 0, stream_loads, "stride streams");
      expect_reached(random_stride > 0 && random_pref_ctrl && PREF_EN != 0, prefetches,
                     "stride streams and PREF_CTRL (prefetches issued)");
      expect_reached(random_write_full > 0 && write_uncached_pct[0] > 0, random_full_writes,
                     "full-line WriteUncached");
      expect_reached(write_uncached_pct[0] > 0, random_partial_writes, "partial WriteUncached");
      expect_reached(atomic_pct[0] > 0, longint'(atomic_bins == RANDOM_ATOMIC_BINS),
                     "Atomics (every operation at both sizes)");
      expect_reached(random_mem_errors, random_read_errors, "memory errors (R)");
      expect_reached(random_mem_errors, random_write_errors, "memory errors (B)");
      expect_reached(random_ecc, longint'(random_single_flips), "data ECC (single flips)");
      expect_reached(random_ecc, longint'(random_double_flips), "data ECC (double flips)");
      expect_reached(random_scrub_interval > 0, random_scrub_corrected, "patrol scrub");
      expect_reached(random_maint_gap > 0, longint'(random_maint_address), "maintenance by address");
      expect_reached(random_maint_gap > 0, longint'(random_maint_setway), "maintenance by set and way");
      expect_reached(random_wide, longint'(address_bits == 42), "wide tags (all 42 line address bits)");
    endtask

    static task test_random(input int lines, input int hot_sets, input int capacity_lines);
      int cycles;
      if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
      knobs(hot_sets > 0 ? 0 : 80);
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
      setup(1'b0);
      random_all(1'b1);
      traffic(cycles, 1'b0);
      report();
    endtask

  endclass

  `TB_TEST(random, random_tests::test_random(128, 0, 64))
  `TB_TEST(random_small, random_tests::test_random(160, 2, 24))
