  localparam int PROGRESS_HOT_SET = 37;
  localparam int PROGRESS_HOT_LINES = 24;
  localparam int PROGRESS_SCRUB_STEP = 16;
  localparam int PROGRESS_SCRUB_PHASE = 5;

  // A set due may be carried for up to 15 intervals and is then scrubbed within 36 cycles in
  // which the lookup pipeline can take a lookup. Those cycles are not seen at the ports, so every
  // cycle is counted as one.
  localparam int PROGRESS_SCRUB_CARRIED = 15;
  localparam int PROGRESS_SCRUB_SET_CYCLES = 36;

  // A fill whose last R beat came just before the flush began may be allocated after the walk
  // has passed its set, so such lines are not counted as present at the start.
  localparam int PROGRESS_FILL_MARGIN = 100;

  longint progress_next_tag = 90000;

  // fills and allocating writes seen at the ports
  logic [41:0] progress_read_lines[BANKS*32];
  longint progress_fill_cycle[logic [41:0]];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (m_axi_arvalid[bank] && m_axi_arready[bank])
          progress_read_lines[bank*32+int'(m_axi_arid[bank*5+:5])] = m_axi_araddr[bank*48+6+:42];
        if (m_axi_rvalid[bank] && m_axi_rready[bank] && m_axi_rlast[bank])
          progress_fill_cycle[progress_read_lines[bank*32+int'(m_axi_rid[bank*5+:5])]] = cycle_count;
      end
      for (int core = 0; core < CORES; core++)
        if (core_gnt_valid[core] && core_gnt_ready[core] && core_gnt_last[core] &&
            (core_gnt_opcode[core*4+:4] == OPC_WRITE_UNCACHED ||
             core_gnt_opcode[core*4+:4] == OPC_ATOMIC))
          progress_fill_cycle[core_gnt_line[core*42+:42]] = cycle_count;
    end
  end

  // one request of one core followed from acceptance to grant, with its fill, the sharer's snoop
  // response and the hit grants of its core that overtake it
  localparam int PROGRESS_BANK = 0;
  localparam int PROGRESS_STREAM_SETS = 16;
  localparam int PROGRESS_WINDOW = 4000;
  localparam int PROGRESS_RELEASE_LIMIT = 20000;

  // No limit is stated for a request waiting for its bank's request slots under traffic, so the
  // miss is timed from its own acceptance, and this limit only ends a run that accepts nothing.
  localparam int PROGRESS_ACCEPT_LIMIT = 200000;

  // An entry holds a data credit before its destination has freed 40 credits (32 takes for other
  // entries, the 4 buffers and margin), and the 4 hits that hold credits can still be granted
  // ahead of it.
  localparam int PROGRESS_HITS_AFTER_FILL = 44;

  // From the snoop offered to the grant of an Upgrade hit with snoops: the figure of an idle
  // block, plus the completion queue wait and the dataless grant lane wait that hold under load.
  localparam int PROGRESS_UPGRADE_FIXED = 21;
  localparam int PROGRESS_COMPLETION_WAIT = 25;
  localparam int PROGRESS_GNTN_LANE_WAIT = 6;
  localparam int PROGRESS_UPGRADE_AFTER_SNOOP = PROGRESS_UPGRADE_FIXED + PROGRESS_COMPLETION_WAIT +
      PROGRESS_GNTN_LANE_WAIT;

  bit progress_watch_on = 1'b0;
  int progress_watch_core;
  logic [41:0] progress_watch_line;
  int progress_watch_sharer;
  longint progress_watch_accept;
  longint progress_watch_fill;
  longint progress_watch_snoop;
  longint progress_watch_offer;
  longint progress_watch_grant;
  longint progress_hit_grants;
  longint progress_fill_hits;
  longint progress_stream_grants;
  bit progress_watch_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      progress_watch_beat = 1'b0;
    end else if (progress_watch_on) begin
      int core;
      core = progress_watch_core;
      if (core_req_valid[core] && core_req_ready[core]) begin
        if (!progress_watch_beat && core_req_addr[core*48+6+:42] == progress_watch_line &&
            progress_watch_accept < 0)
          progress_watch_accept = cycle_count;
        progress_watch_beat = !core_req_last[core];
      end
      if (core_gnt_valid[core] && core_gnt_ready[core] && core_gnt_last[core]) begin
        if (core_gnt_line[core*42+:42] == progress_watch_line) begin
          if (progress_watch_grant < 0) progress_watch_grant = cycle_count;
        end else if (int'(core_gnt_line[core*42+:2]) == PROGRESS_BANK) begin
          progress_hit_grants++;
        end
      end
      if (m_axi_rvalid[PROGRESS_BANK] && m_axi_rready[PROGRESS_BANK] &&
          m_axi_rlast[PROGRESS_BANK] && progress_watch_fill < 0 &&
          progress_read_lines[PROGRESS_BANK*32+int'(m_axi_rid[PROGRESS_BANK*5+:5])] ==
          progress_watch_line) begin
        progress_watch_fill = cycle_count;
        progress_fill_hits = progress_hit_grants;
      end
      if (progress_watch_sharer >= 0 && core_srsp_valid[progress_watch_sharer] &&
          core_srsp_ready[progress_watch_sharer] && core_srsp_last[progress_watch_sharer] &&
          core_srsp_line[progress_watch_sharer*42+:42] == progress_watch_line)
        progress_watch_snoop = cycle_count;
      if (progress_watch_sharer >= 0 && core_snp_valid[progress_watch_sharer] &&
          core_snp_line[progress_watch_sharer*42+:42] == progress_watch_line &&
          progress_watch_offer < 0)
        progress_watch_offer = cycle_count;
      for (int source = 0; source < CORES; source++)
        if (source != core && core_gnt_valid[source] && core_gnt_ready[source] &&
            core_gnt_last[source] && !core_gnt_has_data[source])
          progress_stream_grants++;
    end
  end

  // Core 0 takes a grant only in a window that opens a fixed number of cycles after the first R
  // beat of every third fill of another core, so its credits come back in the cycles in which the
  // fill stage takes a credit for that fill.
  bit progress_steal_on = 1'b0;
  int progress_steal_offset;
  int progress_steal_every;
  int progress_steal_fills;
  logic [63:0] progress_steal_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      progress_steal_open = '0;
      progress_steal_fills = 0;
    end else if (progress_steal_on) begin
      progress_steal_open = progress_steal_open >> 1;
      if (m_axi_rvalid[PROGRESS_BANK] && m_axi_rready[PROGRESS_BANK] &&
          !m_axi_rlast[PROGRESS_BANK] &&
          progress_read_lines[PROGRESS_BANK*32+int'(m_axi_rid[PROGRESS_BANK*5+:5])] !=
          progress_watch_line) begin
        progress_steal_fills++;
        if (progress_steal_fills % progress_steal_every == 0) begin
          progress_steal_open[progress_steal_offset] = 1'b1;
          progress_steal_open[progress_steal_offset+1] = 1'b1;
        end
      end
    end
  end

  always @(negedge clk) if (progress_steal_on) grant_hold[0] = !progress_steal_open[0];

  // writes of the full-cache lines during a flush, to follow the walk from set to set
  bit progress_walk_on = 1'b0;
  longint progress_walk_aw[int];

  always @(posedge clk) begin
    if (rst_n && progress_walk_on)
      for (int bank = 0; bank < BANKS; bank++)
        if (m_axi_awvalid[bank] && m_axi_awready[bank]) begin
          logic [41:0] line;
          longint tag;
          int key;
          line = m_axi_awaddr[bank*48+6+:42];
          tag = longint'(64'(line) >> (2 + SET_BITS));
          key = bank * SETS + int'((line >> 2) & 42'(SETS - 1));
          if (tag >= CSR_FLUSH_TAG && tag < CSR_FLUSH_TAG + 16 && !progress_walk_aw.exists(key))
            progress_walk_aw[key] = cycle_count;
        end
  end

  typedef struct {
    int bank;
    int set;
    logic [47:0] addr;
    int sub;
    int row;
    logic [CSR_WORD_BITS-1:0] bad;
    longint fixed;
  } progress_site_t;

  progress_site_t progress_sites[$];
  bit progress_watch_sites = 1'b0;

  class progress_tests;

    static function void fail(input logic [47:0] addr, input string text);
      yl2_ref_fail(-1, longint'(addr), text);
    endfunction

    static function void full_traffic(input int lines, input bit skip_scrub_sets);
      for (int index = 0; index < lines; index++) begin
        int bank;
        int set;
        bank = int'($urandom_range(BANKS - 1));
        set = int'($urandom_range(SETS - 1));
        if (skip_scrub_sets && set % PROGRESS_SCRUB_STEP == PROGRESS_SCRUB_PHASE) set++;
        progress_next_tag++;
        pool.push_back(make_line(bank, set % SETS, progress_next_tag, SET_BITS));
      end
      for (int core = 0; core < CORES; core++) begin
        issue_pct[core] = 100;
        snoop_ready_pct[core] = 90;
        grant_ready_pct[core] = 90;
        ack_delay_max[core] = 4;
        capacity[core] = 40;
      end
    endfunction

    // every line valid after the flush was allocated after it started
    static function void check_flushed(input longint start, input string what);
      int stale;
      int valid;
      stale = 0;
      valid = 0;
      for (int bank = 0; bank < BANKS; bank++)
        for (int set = 0; set < SETS; set++) begin
          logic [2047:0] tags;
          tags = tag_row(bank, set);
          for (int way = 0; way < 16; way++) begin
            logic [63:0] word;
            logic [41:0] line;
            word = 64'(tags >> (way * tag_word_bits));
            if (!word[TAG_BITS]) continue;
            valid++;
            line = make_line(bank, set, longint'(word[TAG_BITS-1:0]), SET_BITS);
            if (progress_fill_cycle.exists(line) &&
                progress_fill_cycle[line] >= start - longint'(PROGRESS_FILL_MARGIN))
              continue;
            stale++;
            if (stale <= 8)
              fail({line, 6'd0}, $sformatf(
                   "%s: line valid in bank %0d set %0d way %0d, not allocated since the flush began at cycle %0d",
                   what, bank, set, way, start));
          end
        end
      $display("PROGRESS %s: %0d lines valid after the flush, %0d of them not allocated since it began",
               what, valid, stale);
      if (stale > 0) fail(0, $sformatf("%s: %0d lines kept from before the flush", what, stale));
    endfunction

    // time from the first write of one set to the first write of the next set with writes
    static function void walk_report(input string what);
      for (int bank = 0; bank < BANKS; bank++) begin
        int previous;
        int sets;
        int worst_set;
        real worst;
        previous = -1;
        sets = 0;
        worst = 0.0;
        worst_set = -1;
        for (int set = 0; set < SETS; set++) begin
          if (!progress_walk_aw.exists(bank * SETS + set)) continue;
          sets++;
          if (previous >= 0) begin
            real gap;
            gap = real'(progress_walk_aw[bank * SETS + set] - progress_walk_aw[bank * SETS + previous]) /
                real'(set - previous);
            if (gap > worst) begin
              worst = gap;
              worst_set = previous;
            end
          end
          previous = set;
        end
        $display("PROGRESS %s: bank %0d wrote full-cache lines of %0d sets, longest %.1f cycles per set after set %0d",
                 what, bank, sets, worst, worst_set);
      end
    endfunction

    static task flush_round(input string what, output longint start, output longint done);
      csr_tests::csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_FLUSH_DONE);
      progress_walk_aw.delete();
      progress_walk_on = 1'b1;
      csr_tests::csr_flush_start(start);
      csr_tests::csr_flush_wait(start, 400_000, done);
      progress_walk_on = 1'b0;
      walk_report(what);
      if (done >= 0)
        $display("PROGRESS %s: flush-all done in %0d cycles, %.1f cycles per set", what,
                 done - start, real'(done - start) / real'(SETS));
      csr_tests::csr_write("IRQ_ENABLE", 32'h0);
    endtask

    // every core on the lines of one set per bank while flush-all walks a full cache
    static task test_flush_hot_set();
      longint start;
      longint done;
      int valid;
      int dirty;

      csr_tests::csr_write("PREF_CTRL", 32'h0);
      csr_tests::csr_flush_fill_cache();
      valid = csr_tests::csr_valid_lines(dirty);
      $display("PROGRESS full cache: %0d lines valid, %0d dirty", valid, dirty);

      for (int bank = 0; bank < BANKS; bank++)
        for (int tag = 0; tag < PROGRESS_HOT_LINES; tag++) begin
          progress_next_tag++;
          pool.push_back(make_line(bank, PROGRESS_HOT_SET % SETS, progress_next_tag, SET_BITS));
        end
      full_traffic(0, 1'b0);
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 20 + 10 * bank, 85, 1'b1, 1'b0);
      random_all(1'b1);
      run_cycles(3000);

      flush_round("hot set under full traffic", start, done);
      random_all(1'b0);
      wait_idle(32);
      for (int index = 0; index < yl2_ref_line_count(); index++) begin
        logic [47:0] addr;
        addr = {42'(yl2_ref_line_at(index)), 6'd0};
        yl2_ref_window_final(longint'(addr[47:6]), csr_tests::csr_memory_data(addr),
                             csr_tests::csr_memory_poison(addr), start,
                             "memory after flush-all with a hot set");
      end
      check_inclusion("flush-all with a hot set");
      if (done >= 0) check_flushed(start, "flush-all with a hot set");

      // with the traffic stopped a second flush leaves nothing held
      flush_round("after the hot set traffic", start, done);
      wait_idle(32);
      valid = csr_tests::csr_valid_lines(dirty);
      if (valid != 0) fail(0, $sformatf("%0d lines valid after an idle flush-all", valid));
      for (int index = 0; index < yl2_ref_line_count(); index++)
        for (int core = 0; core < CORES; core++)
          if (yl2_ref_l1_state(core, yl2_ref_line_at(index)) != ST_I)
            yl2_ref_fail(core, yl2_ref_line_at(index) << 6, "L1 holds a line after flush-all");
    endtask

    // same-set lookups

    static function void same_set_command(input int core, input int kind, input logic [47:0] addr);
      case (kind)
        0: push(core, CMD_LOAD, addr);
        1: push(core, CMD_STORE, addr);
        2: push(core, CMD_EVICT, addr);
        3: push(core, CMD_READ_UNCACHED, addr);
        4: push_write(core, addr, 64'(core + 1) << (8 * (core % 4)), 1'b0);
        5: push_write(core, addr, '1, 1'b1);
        default: push_atomic(core, addr, core % 2 == 0 ? AMO_ADD : AMO_SWAP, 1'b1, 64'(core) + 1);
      endcase
    endfunction

    static function int same_set_kind();
      int roll;
      roll = int'($urandom_range(99));
      if (roll < 35) return 0;
      if (roll < 60) return 1;
      if (roll < 70) return 2;
      if (roll < 80) return 3;
      if (roll < 86) return 4;
      if (roll < 90) return 5;
      return amo_enabled != 0 ? 6 : 0;
    endfunction

    // every core issues to one set of one bank in the same cycle or a few cycles apart, to
    // different lines or all to one line, so lookups of the set follow each other at every distance
    static task test_same_set_back_to_back();
      logic [41:0] lines[BANKS][20];
      for (int bank = 0; bank < BANKS; bank++)
        for (int tag = 0; tag < 20; tag++)
          lines[bank][tag] = make_line(bank, (3 + 40 * bank) % SETS, 95000 + longint'(tag), SET_BITS);
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 6 + 4 * bank, 100, 1'b1, 1'b0);

      for (int round = 0; round < 320; round++) begin
        int bank;
        bit one_line;
        logic [41:0] target;
        int kind[CORES];
        logic [47:0] addr[CORES];
        int delay[CORES];
        bank = round % BANKS;
        one_line = round % 8 >= 5;
        target = lines[bank][$urandom_range(19)];
        for (int core = 0; core < CORES; core++) begin
          logic [41:0] line;
          line = one_line ? target : lines[bank][$urandom_range(19)];
          kind[core] = same_set_kind();
          addr[core] = {line, 3'($urandom_range(7)), 3'd0};
          delay[core] = round % 16 < 8 ? 0 : int'($urandom_range(round % 4 + 1));
        end
        for (int step = 0; step <= 4; step++) begin
          @(negedge clk);
          for (int core = 0; core < CORES; core++)
            if (delay[core] == step) same_set_command(core, kind[core], addr[core]);
        end
        wait_idle(8);
        if (round % 16 == 15) check_inclusion($sformatf("same set, round %0d", round));
      end
    endtask

    // patrol scrub

    static function logic [CSR_WORD_BITS-1:0] site_word(input progress_site_t site);
      logic [511:0] value;
      value = data_row(site.bank, site.sub, site.row);
      return value[CSR_WORD_BITS+:CSR_WORD_BITS];
    endfunction

    // one flipped bit in word 1 of beat 0 of a full-cache line at every step of every bank
    static task place_sites();
      progress_sites.delete();
      @(negedge clk);
      for (int bank = 0; bank < BANKS; bank++)
        for (int set = PROGRESS_SCRUB_PHASE; set < SETS; set += PROGRESS_SCRUB_STEP) begin
          progress_site_t site;
          int way;
          int tag;
          site.bank = bank;
          site.set = set;
          tag = set / PROGRESS_SCRUB_STEP % 16;
          site.addr = address(bank, set, CSR_FLUSH_TAG + longint'(tag), 0);
          if (!csr_tests::csr_data_place(site.addr, 0, site.sub, site.row, way)) continue;
          csr_tests::csr_flip_data(site.addr, 0, 1, 4);
          site.bad = site_word(site);
          site.fixed = -1;
          progress_sites.push_back(site);
        end
    endtask

    static task scrub_round(input int interval, input int span_sets);
      int needed;
      int limit;
      bit enough;
      longint slack;

      place_sites();
      csr_tests::csr_write("SCRUB_INTERVAL", 32'(interval));
      csr_tests::csr_write("SCRUB_CTRL", 32'h1);
      needed = span_sets / PROGRESS_SCRUB_STEP + 1;
      slack = longint'(PROGRESS_SCRUB_CARRIED * interval) + longint'(PROGRESS_SCRUB_SET_CYCLES);
      limit = (SETS + span_sets + PROGRESS_SCRUB_STEP) * interval + 4000;
      enough = 1'b0;
      for (int count = 0; count < limit && !enough; count += 4) begin
        int fixed[BANKS];
        run_cycles(4);
        @(negedge clk);
        for (int bank = 0; bank < BANKS; bank++) fixed[bank] = 0;
        foreach (progress_sites[i]) begin
          if (progress_sites[i].fixed < 0 && site_word(progress_sites[i]) != progress_sites[i].bad)
            progress_sites[i].fixed = cycle_count;
          if (progress_sites[i].fixed >= 0) fixed[progress_sites[i].bank]++;
        end
        enough = 1'b1;
        for (int bank = 0; bank < BANKS; bank++) if (fixed[bank] < needed) enough = 1'b0;
      end
      csr_tests::csr_write("SCRUB_CTRL", 32'h0);

      // sets already due are still scrubbed after the clear
      run_cycles(2000);

      for (int bank = 0; bank < BANKS; bank++) begin
        progress_site_t fixed[$];
        longint expected;
        longint seen;
        longint step_min;
        longint step_max;
        foreach (progress_sites[i])
          if (progress_sites[i].bank == bank && progress_sites[i].fixed >= 0)
            fixed.push_back(progress_sites[i]);
        for (int i = 1; i < fixed.size(); i++)
          for (int j = i; j > 0 && fixed[j].fixed < fixed[j-1].fixed; j--) begin
            progress_site_t swap;
            swap = fixed[j];
            fixed[j] = fixed[j-1];
            fixed[j-1] = swap;
          end
        if (fixed.size() < needed) begin
          fail(0, $sformatf("interval %0d: bank %0d corrected %0d of the %0d sites needed in %0d cycles",
                            interval, bank, fixed.size(), needed, limit));
          continue;
        end
        expected = 0;
        step_min = -1;
        step_max = 0;
        for (int i = 1; i < needed; i++) begin
          int distance;
          longint step;
          distance = (fixed[i].set - fixed[i-1].set + SETS) % SETS;
          if (distance != PROGRESS_SCRUB_STEP)
            fail(fixed[i].addr, $sformatf(
                 "interval %0d: bank %0d scrubbed set %0d after set %0d, expected set %0d",
                 interval, bank, fixed[i].set, fixed[i-1].set,
                 (fixed[i-1].set + PROGRESS_SCRUB_STEP) % SETS));
          expected += longint'(distance) * longint'(interval);
          step = fixed[i].fixed - fixed[i-1].fixed;
          if (step_min < 0 || step < step_min) step_min = step;
          if (step > step_max) step_max = step;
        end
        seen = fixed[needed-1].fixed - fixed[0].fixed;
        $display("PROGRESS scrub interval %0d bank %0d: %0d sets in %0d cycles, expected %0d (%.1f cycles per set), steps of %0d sets took %0d to %0d cycles",
                 interval, bank, span_sets, seen, expected, real'(seen) / real'(span_sets),
                 PROGRESS_SCRUB_STEP, step_min, step_max);
        if (seen < expected - slack || seen > expected + slack)
          fail(fixed[0].addr, $sformatf(
               "interval %0d: bank %0d scrubbed %0d sets in %0d cycles, expected %0d within %0d",
               interval, bank, span_sets, seen, expected, slack));
      end

      // sites the scrub did not reach get their bit back, so the next round flips good words
      @(negedge clk);
      foreach (progress_sites[i])
        if (progress_sites[i].fixed < 0 && site_word(progress_sites[i]) == progress_sites[i].bad)
          csr_tests::csr_flip_data(progress_sites[i].addr, 0, 1, 4);
    endtask

    // the scrub keeps its interval in a full cache while every core runs
    static task test_scrub_rate_traffic();
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      csr_tests::csr_flush_fill_cache();
      full_traffic(384, 1'b1);
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 20, 100, 1'b1, 1'b0);
      random_all(1'b1);
      run_cycles(2000);
      scrub_round(512, 3 * PROGRESS_SCRUB_STEP);
      scrub_round(64, SETS - PROGRESS_SCRUB_STEP);
      random_all(1'b0);
      wait_idle(32);
    endtask


    static function void mark_sites();
      foreach (progress_sites[i])
        if (progress_sites[i].fixed < 0 && site_word(progress_sites[i]) != progress_sites[i].bad)
          progress_sites[i].fixed = cycle_count;
    endfunction

    // The sites of one bank must be scrubbed one step apart in time order. With check_rate, the
    // sites scrubbed between from and to must also follow the interval within the carried slack.
    static function int maint_sites(input int bank, input int interval, input longint from,
                                    input longint to, input bit check_rate, input string what);
      progress_site_t fixed[$];
      longint first;
      longint last;
      longint expected;
      int count;
      foreach (progress_sites[i])
        if (progress_sites[i].bank == bank && progress_sites[i].fixed >= 0)
          fixed.push_back(progress_sites[i]);
      for (int i = 1; i < fixed.size(); i++)
        for (int j = i; j > 0 && fixed[j].fixed < fixed[j-1].fixed; j--) begin
          progress_site_t swap;
          swap = fixed[j];
          fixed[j] = fixed[j-1];
          fixed[j-1] = swap;
        end
      count = 0;
      expected = 0;
      first = -1;
      last = -1;
      for (int i = 0; i < fixed.size(); i++) begin
        if (i > 0 && (fixed[i].set - fixed[i-1].set + SETS) % SETS != PROGRESS_SCRUB_STEP)
          fail(fixed[i].addr, $sformatf(
               "%s: bank %0d scrubbed set %0d after set %0d, expected set %0d", what, bank,
               fixed[i].set, fixed[i-1].set, (fixed[i-1].set + PROGRESS_SCRUB_STEP) % SETS));
        if (fixed[i].fixed < from || fixed[i].fixed > to) continue;
        if (first >= 0) expected += longint'(PROGRESS_SCRUB_STEP) * longint'(interval);
        else first = fixed[i].fixed;
        last = fixed[i].fixed;
        count++;
      end
      $display("PROGRESS %s: bank %0d scrubbed %0d sites from cycle %0d to %0d, %0d cycles at the interval",
               what, bank, count, first, last, expected);
      if (check_rate && count >= 2 &&
          (last - first < expected - longint'(PROGRESS_SCRUB_CARRIED * interval) -
           longint'(PROGRESS_SCRUB_SET_CYCLES) ||
           last - first > expected + longint'(PROGRESS_SCRUB_CARRIED * interval) +
           longint'(PROGRESS_SCRUB_SET_CYCLES)))
        fail(fixed[0].addr, $sformatf("%s: bank %0d took %0d cycles for %0d steps, expected %0d",
                                      what, bank, last - first, count - 1, expected));
      return count;
    endfunction

    // Clean operations on bank 0 follow one another while the cache is full, every core runs and
    // the scrub is at its minimum interval. Maintenance then takes the service lookups of bank 0
    // first, and the scrub of that bank keeps no share and may lose ticks. Every bank must still
    // scrub its sets in order, the other banks must keep the interval throughout, and bank 0 must
    // keep it again once the maintenance has stopped and its carried sets are done.
    static task test_scrub_rate_maint();
      int interval;
      longint maint_start;
      longint maint_end;
      longint finish_cycle;
      int operations;
      int later;
      interval = 64;
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      csr_tests::csr_flush_fill_cache();
      full_traffic(384, 1'b1);
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 20, 100, 1'b1, 1'b0);
      random_all(1'b1);
      run_cycles(2000);
      place_sites();
      progress_watch_sites = 1'b1;
      csr_tests::csr_write("SCRUB_INTERVAL", 32'(interval));
      csr_tests::csr_write("SCRUB_CTRL", 32'h1);
      run_cycles(2000);

      maint_start = cycle_count;
      operations = 0;
      while (cycle_count < maint_start + 6000) begin
        logic [47:0] addr;
        int set;
        int tag;
        set = 1 + (operations * 7) % (SETS - 1);
        if (set % PROGRESS_SCRUB_STEP == PROGRESS_SCRUB_PHASE) set++;
        tag = operations % 16;
        addr = address(0, set % SETS, CSR_FLUSH_TAG + longint'(tag), 0);
        csr_tests::csr_mnt_address(CSR_MNT_CLEAN, addr, "clean of bank 0 during the scrub");
        csr_tests::csr_expect_memory_latest(addr, "line after a clean during the scrub");
        operations++;
      end
      maint_end = cycle_count;
      run_cycles(9000);
      finish_cycle = cycle_count;
      csr_tests::csr_write("SCRUB_CTRL", 32'h0);
      random_all(1'b0);
      wait_idle(32);
      progress_watch_sites = 1'b0;

      $display("PROGRESS %0d clean operations on bank 0 in %0d cycles", operations,
               maint_end - maint_start);
      void'(maint_sites(0, interval, maint_start, maint_end, 1'b0, "during maintenance"));
      later = maint_sites(0, interval, maint_end + 1000, finish_cycle, 1'b1, "after maintenance");
      if (later < 3)
        fail(0, $sformatf("bank 0 scrubbed %0d sites after the maintenance stopped", later));
      for (int bank = 1; bank < BANKS; bank++)
        if (maint_sites(bank, interval, maint_start, finish_cycle, 1'b1, "beside maintenance") < 3)
          fail(0, $sformatf("bank %0d scrubbed too few sites beside the maintenance", bank));
    endtask

    // credit starvation and dataless grant starvation

    static function void watch(input int core, input logic [41:0] line, input int sharer);
      progress_watch_core = core;
      progress_watch_line = line;
      progress_watch_sharer = sharer;
      progress_watch_accept = -1;
      progress_watch_fill = -1;
      progress_watch_snoop = -1;
      progress_watch_offer = -1;
      progress_watch_grant = -1;
      progress_hit_grants = 0;
      progress_fill_hits = 0;
      progress_stream_grants = 0;
      progress_watch_on = 1'b1;
    endfunction

    static function logic [41:0] stream_line(input int set_base);
      progress_next_tag++;
      return make_line(PROGRESS_BANK, PROGRESS_STREAM_SETS + set_base % (SETS - PROGRESS_STREAM_SETS),
                       progress_next_tag, SET_BITS);
    endfunction

    // misses of cores 1 to 7 keep the fill stage of the bank taking grant credits
    static function void top_up_misses();
      for (int core = 1; core < CORES; core++)
        if (cmd_queue[core].size() < 2)
          push(core, CMD_LOAD, {stream_line(int'($urandom_range(SETS - 1))), 3'(core), 3'd0});
    endfunction

    // The stream of read hits stops once the miss has waited a whole window, to see whether its
    // grant then follows.
    static task credit_round(input int ready_pct, input int offset,
                             input logic [41:0] hot[PROGRESS_STREAM_SETS], inout int next_hot,
                             output string result, output bit starved);
      logic [41:0] miss;
      longint start;
      longint hits;
      longint after_fill;
      string throttle;
      if (offset < 0) begin
        grant_ready_pct[0] = ready_pct;
        throttle = $sformatf("grant ready %0d%%", ready_pct);
      end else begin
        grant_ready_pct[0] = 100;
        progress_steal_offset = offset;
        progress_steal_every = 3;
        progress_steal_on = 1'b1;
        throttle = $sformatf("grants taken %0d cycles after every third fill", offset);
      end
      for (int count = 0; count < 300; count++) begin
        @(negedge clk);
        top_up_misses();
        if (cmd_queue[0].size() < 2) begin
          push(0, CMD_READ_UNCACHED, {hot[next_hot % PROGRESS_STREAM_SETS], 3'(next_hot % 8), 3'd0});
          next_hot++;
        end
      end

      miss = stream_line(int'($urandom_range(SETS - 1)));
      watch(0, miss, -1);
      @(negedge clk);
      push(0, CMD_LOAD, {miss, 6'd0});
      start = cycle_count;
      while (progress_watch_grant < 0 && (progress_watch_accept < 0 ?
             cycle_count < start + longint'(PROGRESS_ACCEPT_LIMIT) :
             cycle_count < progress_watch_accept + longint'(PROGRESS_WINDOW))) begin
        @(negedge clk);
        top_up_misses();
        if (cmd_queue[0].size() < 2) begin
          push(0, CMD_READ_UNCACHED, {hot[next_hot % PROGRESS_STREAM_SETS], 3'(next_hot % 8), 3'd0});
          next_hot++;
        end
      end
      starved = progress_watch_grant < 0;
      hits = progress_hit_grants;
      after_fill = progress_watch_fill >= 0 ? progress_hit_grants - progress_fill_hits : -1;

      // the hits stop and the misses of the other cores go on
      progress_steal_on = 1'b0;
      grant_hold[0] = 1'b0;
      start = cycle_count;
      while (progress_watch_grant < 0 && cycle_count < start + longint'(PROGRESS_RELEASE_LIMIT)) begin
        @(negedge clk);
        top_up_misses();
      end
      if (progress_watch_grant >= 0 && !starved) after_fill = progress_hit_grants - progress_fill_hits;
      result = $sformatf(
          "%s: miss %h accepted at cycle %0d, last R beat at %0d, granted at %0d, %0d hit grants of core 0 from bank %0d after the last R beat (%0d in the window)",
          throttle, {miss, 6'd0}, progress_watch_accept, progress_watch_fill, progress_watch_grant,
          after_fill, PROGRESS_BANK, hits);
      $display("PROGRESS credit steal, %s", result);
      if (!starved && after_fill > longint'(PROGRESS_HITS_AFTER_FILL)) begin
        starved = 1'b1;
        result = {result, $sformatf(", more than %0d", PROGRESS_HITS_AFTER_FILL)};
      end
      if (progress_watch_accept < 0) result = {result, ", never accepted"};
      else if (progress_watch_grant < 0) result = {result, ", never granted"};
      progress_watch_on = 1'b0;
    endtask

    // Core 0 reads lines of one bank that the L2 holds and takes its grants slowly, while a miss of
    // core 0 to the same bank waits for a grant credit and cores 1 to 7 keep fills arriving.
    static task test_gnt_credit_steal();
      logic [41:0] hot[PROGRESS_STREAM_SETS];
      int settings[3];
      string results[$];
      int next_hot;
      int failed;
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 8, 100, 1'b1, 1'b0);
      for (int index = 0; index < PROGRESS_STREAM_SETS; index++) begin
        progress_next_tag++;
        hot[index] = make_line(PROGRESS_BANK, index, progress_next_tag, SET_BITS);
        push_write(1 + index % 7, {hot[index], 6'd0}, '1, 1'b1);
      end
      wait_idle(32);

      // the other cores hold every line they read and keep at most 28 misses in the bank
      for (int core = 1; core < CORES; core++) begin
        capacity[core] = 100_000;
        max_outstanding[core] = 4;
      end

      settings[0] = 50;
      settings[1] = 25;
      settings[2] = 10;
      next_hot = 0;
      failed = 0;
      foreach (settings[index]) begin
        string result;
        bit starved;
        credit_round(settings[index], -1, hot, next_hot, result, starved);
        if (starved) begin
          failed++;
          results.push_back(result);
        end
      end
      for (int offset = 0; offset < 8; offset++) begin
        string result;
        bit starved;
        credit_round(100, offset, hot, next_hot, result, starved);
        if (starved) begin
          failed++;
          results.push_back(result);
        end
      end
      grant_ready_pct[0] = 100;
      wait_idle(32);
      foreach (results[index]) fail(0, {"miss of core 0 starved of grant credits, ", results[index]});
    endtask

    // sources 1 to 8 each keep one-beat WriteUncached hits on lines no L1 holds coming to the bank
    static function void top_up_writes(input logic [41:0] lines[CORES][PROGRESS_STREAM_SETS],
                                       inout int next[CORES]);
      for (int source = 1; source < CORES; source++)
        if (cmd_queue[source].size() < 2) begin
          int word;
          word = next[source] % 8;
          push_write(source, {lines[source][next[source] % PROGRESS_STREAM_SETS], 3'(word), 3'd0},
                     64'hFF << (8 * word), 1'b0);
          next[source]++;
        end
      if (u_io.commands.size() < 2) begin
        void'(io_push_write(next[0] % 16, {lines[0][next[0] % PROGRESS_STREAM_SETS], 6'd0} +
                            (next[0] % 2 == 1 ? 48'd32 : 48'd0), 0, 5, 2'd1, 0));
        next[0]++;
      end
    endfunction

    // An Upgrade from a sharer of a line that another L1 shares needs a snoop, and its grant without
    // data leaves from a miss entry while every lookup of the bank grants a WriteUncached hit.
    static task test_gntn_starve();
      logic [41:0] lines[CORES][PROGRESS_STREAM_SETS];
      int next[CORES];
      int sharers[3];
      string results[$];
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      u_io.aw_pct = 100;
      u_io.w_pct = 100;
      u_io.bready_pct = 100;
      u_io.max_writes = 8;

      // lines of the stream, present, dirty and held by no L1 (lines[0] for the I/O port)
      for (int source = 0; source < CORES; source++) begin
        next[source] = 0;
        for (int index = 0; index < PROGRESS_STREAM_SETS; index++) begin
          progress_next_tag++;
          lines[source][index] = make_line(PROGRESS_BANK, 4 * source + index % 4 + 32 * (index / 4),
                                           progress_next_tag, SET_BITS);
          push_write(source, {lines[source][index], 6'd0}, '1, 1'b1);
        end
      end
      wait_idle(32);

      sharers[0] = 1;
      sharers[1] = 4;
      sharers[2] = 7;
      foreach (sharers[round]) begin
        logic [41:0] line;
        longint limit;
        longint start;
        bit starved;
        string result;
        line = stream_line(3 + 64 * round);
        push(sharers[round], CMD_LOAD, {line, 6'd0});
        wait_idle(16);
        push(0, CMD_LOAD, {line, 6'd0});
        wait_idle(16);
        if (yl2_ref_l1_state(0, longint'(line)) != ST_S ||
            yl2_ref_l1_state(sharers[round], longint'(line)) != ST_S)
          fail({line, 6'd0}, "set-up: the line is not shared by core 0 and its other sharer");

        for (int count = 0; count < 300; count++) begin
          @(negedge clk);
          top_up_writes(lines, next);
        end
        watch(0, line, sharers[round]);
        push(0, CMD_STORE, {line, 3'(round), 3'd0});
        start = cycle_count;
        while (progress_watch_grant < 0 && cycle_count < start + longint'(PROGRESS_WINDOW)) begin
          @(negedge clk);
          top_up_writes(lines, next);
        end
        limit = progress_watch_offer < 0 || progress_watch_snoop < 0 ? -1 :
            progress_watch_snoop - progress_watch_offer + longint'(PROGRESS_UPGRADE_AFTER_SNOOP);
        starved = progress_watch_grant < 0 || limit < 0 ||
            progress_watch_grant - progress_watch_offer > limit;
        result = $sformatf(
            "Upgrade of line %h from core 0 with core %0d sharing: accepted at cycle %0d, snoop offered at %0d and answered at %0d, granted at %0d (at most %0d cycles after the snoop offered), %0d grants without data to sources 1 to 7 meanwhile",
            {line, 6'd0}, sharers[round], progress_watch_accept, progress_watch_offer,
            progress_watch_snoop, progress_watch_grant, limit, progress_stream_grants);
        start = cycle_count;
        while (progress_watch_grant < 0 && cycle_count < start + longint'(PROGRESS_RELEASE_LIMIT))
          @(negedge clk);
        if (starved && progress_watch_grant >= 0 && progress_watch_grant >= start)
          result = {result, $sformatf(", granted at %0d once the stream stopped", progress_watch_grant)};
        $display("PROGRESS dataless grant, %s", result);
        if (starved) results.push_back(result);
        progress_watch_on = 1'b0;
        wait_idle(16);
        if (yl2_ref_l1_state(0, longint'(line)) < ST_E)
          fail({line, 6'd0}, "Upgrade not granted E");
      end
      foreach (results[index]) fail(0, {"grant without data starved, ", results[index]});
    endtask

  endclass

  `TB_TEST(gnt_credit_steal, progress_tests::test_gnt_credit_steal())
  `TB_TEST(gntn_starve, progress_tests::test_gntn_starve())
  `TB_TEST(same_set_back_to_back, progress_tests::test_same_set_back_to_back())
  `TB_TEST(flush_hot_set, progress_tests::test_flush_hot_set())
  // the sites are read every four cycles while a test watches them
  always @(posedge clk)
    if (rst_n && progress_watch_sites && cycle_count % 4 == 0) progress_tests::mark_sites();

  `TB_TEST(scrub_rate_maint, progress_tests::test_scrub_rate_maint())
  `TB_TEST(scrub_rate_traffic, progress_tests::test_scrub_rate_traffic())
