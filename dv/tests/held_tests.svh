  // A request may find every request that can be in the block at once ahead of it, and each of
  // those may need a miss of its own with a back-invalidation and a writeback: the Atomic miss
  // figure (25 + A + R) plus S, W and the 34-cycle retirement bound. A, R, S and W are the largest
  // seen so far at the ports.
  localparam int HELD_MISS_FIXED = 25;
  localparam int HELD_RETIRE = 34;
  localparam int HELD_OUTSTANDING = 4;
  localparam int HELD_IO_LINES = 32;
  localparam int HELD_AHEAD = CORES * HELD_OUTSTANDING + HELD_IO_LINES + 1;

  // A maintenance operation waits for the requests acting on its line (one per core and one of the
  // I/O port), then takes up to three lookups within the 16-cycle maintenance share, and its snoop
  // and array write are taken at the Atomic hit figure with snoops (30 + S), plus its writeback.
  localparam int HELD_LINE_AHEAD = CORES + 1;
  localparam int HELD_MNT_SHARE = 16;
  localparam int HELD_MNT_LOOKUPS = 3;
  localparam int HELD_SNOOP_FIXED = 30;

  localparam int HELD_CHECK_EVERY = 16;
  localparam int HELD_REPORTS = 4;
  localparam int HELD_ATOMIC_BINS = 18;
  localparam int HELD_SETS = 2;
  localparam int HELD_LINES_PER_SET = 10;
  localparam int HELD_USABLE_WAYS = 12;
  localparam int HELD_MNT_CLEAN = 1;
  localparam int HELD_MNT_CLEAN_INVALIDATE = 3;
  localparam int HELD_IO_IDS = 6;

  typedef struct {
    int core;
    logic [41:0] line;
    logic [3:0] opcode;
    longint accept;
  } held_request_t;

  typedef struct {
    int serial;
    bit write;
    logic [41:0] line;
    longint pushed;
  } held_io_t;

  bit held_watch_on = 1'b0;
  int held_reported = 0;

  // core requests from the first beat to the last beat of the grant, keyed {core, line}
  held_request_t held_open[logic [44:0]];
  bit held_req_beat[CORES];
  bit held_write_first[CORES];
  longint held_longest = 0;

  // I/O transactions pushed by the test
  held_io_t held_io_open[$];
  longint held_io_longest = 0;

  // environment times at the ports
  bit held_ar_shown[BANKS];
  longint held_ar_since[BANKS];
  longint held_ar_at[BANKS][32];
  bit held_aw_shown[BANKS];
  longint held_aw_since[BANKS];
  longint held_aw_at[BANKS][32];
  bit held_snp_shown[CORES];
  longint held_snp_since[CORES];
  longint held_snp_at[logic [44:0]];
  int held_a_max = 0;
  int held_r_max = 0;
  int held_w_max = 0;
  int held_s_max = 0;
  longint held_line_read[logic [41:0]];
  longint held_line_snooped[logic [41:0]];

  // reach
  longint held_full_writes = 0;
  longint held_partial_writes = 0;
  longint held_atomics[HELD_ATOMIC_BINS];
  longint held_evictions = 0;
  longint held_core_misses = 0;
  longint held_core_snooped = 0;
  longint held_io_full = 0;
  longint held_io_partial = 0;
  longint held_io_reads = 0;
  longint held_io_misses = 0;
  int held_mnt_done[4];
  int held_mnt_owned = 0;
  longint held_mnt_longest = 0;
  int held_mnt_windows = 0;

  // maintenance in progress, whose line takes no I/O write
  bit held_mnt_busy = 1'b0;
  logic [41:0] held_mnt_line;
  bit held_running = 1'b0;

  // partitioning
  int held_ways[16];
  logic [15:0] held_masks[4];
  logic [15:0] held_allowed = '0;
  int held_class_of[9];

  function automatic int held_cost();
    return HELD_MISS_FIXED + held_a_max + held_r_max + held_s_max + held_w_max + HELD_RETIRE;
  endfunction

  function automatic longint held_request_bound();
    return longint'(HELD_AHEAD) * longint'(held_cost());
  endfunction

  function automatic longint held_mnt_bound();
    return longint'(HELD_LINE_AHEAD) * longint'(held_cost()) +
        longint'(HELD_MNT_LOOKUPS * HELD_MNT_SHARE) + longint'(HELD_SNOOP_FIXED) +
        longint'(held_s_max) + longint'(held_w_max);
  endfunction

  function automatic void held_fail(input logic [47:0] addr, input string text);
    if (held_reported >= HELD_REPORTS) return;
    held_reported++;
    yl2_ref_fail(-1, longint'(addr), text);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int core = 0; core < CORES; core++) begin
        held_req_beat[core] = 1'b0;
        held_snp_shown[core] = 1'b0;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        held_ar_shown[bank] = 1'b0;
        held_aw_shown[bank] = 1'b0;
      end
    end else if (held_watch_on) begin

      // requests, grants and snoops of the cores
      for (int core = 0; core < CORES; core++) begin
        logic [3:0] opcode;
        logic [41:0] line;
        opcode = core_req_opcode[core*4+:4];
        line = core_req_addr[core*48+6+:42];
        if (core_req_valid[core] && core_req_ready[core]) begin
          if (!held_req_beat[core]) begin
            held_request_t request;
            request.core = core;
            request.line = line;
            request.opcode = opcode;
            request.accept = cycle_count;
            held_open[{3'(core), line}] = request;
            if (opcode == OPC_EVICT_CLEAN || opcode == OPC_EVICT_DIRTY) held_evictions++;
            if (opcode == OPC_ATOMIC && core_req_amo_op[core*4+:4] < 4'd9)
              held_atomics[2*core_req_amo_op[core*4+:4]+core_req_amo_size[core]]++;
          end
          if (opcode == OPC_WRITE_UNCACHED) begin
            if (!core_req_last[core]) held_write_first[core] = &core_req_mask[core*32+:32];
            else if (core_req_two_beats[core] && held_write_first[core] &&
                     &core_req_mask[core*32+:32])
              held_full_writes++;
            else held_partial_writes++;
          end
          held_req_beat[core] = !core_req_last[core];
        end

        if (core_gnt_valid[core] && core_gnt_ready[core] && core_gnt_last[core]) begin
          logic [44:0] key;
          key = {3'(core), core_gnt_line[core*42+:42]};
          if (held_open.exists(key)) begin
            held_request_t request;
            request = held_open[key];
            if (cycle_count - request.accept > held_longest)
              held_longest = cycle_count - request.accept;
            if ((request.opcode == OPC_WRITE_UNCACHED || request.opcode == OPC_ATOMIC) &&
                held_line_read.exists(request.line) &&
                held_line_read[request.line] >= request.accept)
              held_core_misses++;
            if ((request.opcode == OPC_WRITE_UNCACHED || request.opcode == OPC_ATOMIC) &&
                held_line_snooped.exists(request.line) &&
                held_line_snooped[request.line] >= request.accept)
              held_core_snooped++;
            held_open.delete(key);
          end
        end

        if (core_snp_valid[core] && !held_snp_shown[core]) begin
          held_snp_shown[core] = 1'b1;
          held_snp_since[core] = cycle_count;
        end
        if (core_snp_valid[core] && core_snp_ready[core]) begin
          held_snp_shown[core] = 1'b0;
          held_snp_at[{3'(core), core_snp_line[core*42+:42]}] = held_snp_since[core];
          held_line_snooped[core_snp_line[core*42+:42]] = cycle_count;
        end
        if (core_srsp_valid[core] && core_srsp_ready[core] && core_srsp_last[core]) begin
          logic [44:0] key;
          key = {3'(core), core_srsp_line[core*42+:42]};
          if (held_snp_at.exists(key)) begin
            if (int'(cycle_count - held_snp_at[key]) > held_s_max)
              held_s_max = int'(cycle_count - held_snp_at[key]);
            held_snp_at.delete(key);
          end
        end
      end

      // memory reads and writes
      for (int bank = 0; bank < BANKS; bank++) begin
        if (m_axi_arvalid[bank] && !held_ar_shown[bank]) begin
          held_ar_shown[bank] = 1'b1;
          held_ar_since[bank] = cycle_count;
        end
        if (m_axi_arvalid[bank] && m_axi_arready[bank]) begin
          held_ar_shown[bank] = 1'b0;
          if (int'(cycle_count - held_ar_since[bank]) > held_a_max)
            held_a_max = int'(cycle_count - held_ar_since[bank]);
          held_ar_at[bank][int'(m_axi_arid[bank*5+:5])] = cycle_count;
          held_line_read[m_axi_araddr[bank*48+6+:42]] = cycle_count;
        end
        if (m_axi_rvalid[bank] && m_axi_rready[bank] && m_axi_rlast[bank]) begin
          int time_r;
          time_r = int'(cycle_count - held_ar_at[bank][int'(m_axi_rid[bank*5+:5])]);
          if (time_r > held_r_max) held_r_max = time_r;
        end
        if (m_axi_awvalid[bank] && !held_aw_shown[bank]) begin
          held_aw_shown[bank] = 1'b1;
          held_aw_since[bank] = cycle_count;
        end
        if (m_axi_awvalid[bank] && m_axi_awready[bank]) begin
          held_aw_shown[bank] = 1'b0;
          held_aw_at[bank][int'(m_axi_awid[bank*5+:5])] = held_aw_since[bank];
        end
        if (m_axi_bvalid[bank] && m_axi_bready[bank]) begin
          int time_w;
          time_w = int'(cycle_count - held_aw_at[bank][int'(m_axi_bid[bank*5+:5])]);
          if (time_w > held_w_max) held_w_max = time_w;
        end
      end

      // progress
      if (cycle_count % longint'(HELD_CHECK_EVERY) == 0) begin
        longint bound;
        held_io_t still[$];
        bound = held_request_bound();
        still.delete();
        foreach (held_open[key]) begin
          held_request_t request;
          request = held_open[key];
          if (cycle_count - request.accept > bound)
            held_fail({request.line, 6'd0}, $sformatf(
                      "core %0d opcode %0d accepted at cycle %0d not granted after %0d cycles, bound %0d (cost %0d: A %0d R %0d S %0d W %0d)",
                      request.core, request.opcode, request.accept, cycle_count - request.accept,
                      bound, held_cost(), held_a_max, held_r_max, held_s_max, held_w_max));
        end

        foreach (held_io_open[index]) begin
          held_io_t item;
          longint accepted;
          longint done;
          item = held_io_open[index];
          accepted = u_io.accept_cycle(item.serial);
          done = u_io.done_cycle(item.serial);
          if (done >= 0) begin
            if (done - accepted > held_io_longest) held_io_longest = done - accepted;
            if (item.write && held_line_read.exists(item.line) &&
                held_line_read[item.line] >= accepted)
              held_io_misses++;
            continue;
          end
          still.push_back(item);
          if (accepted < 0 && cycle_count - item.pushed > bound)
            held_fail({item.line, 6'd0}, $sformatf(
                      "I/O %s serial %0d pushed at cycle %0d not accepted after %0d cycles, bound %0d",
                      item.write ? "write" : "read", item.serial, item.pushed,
                      cycle_count - item.pushed, bound));
          else if (accepted >= 0 && cycle_count - accepted > bound)
            held_fail({item.line, 6'd0}, $sformatf(
                      "I/O %s serial %0d accepted at cycle %0d not answered after %0d cycles, bound %0d",
                      item.write ? "write" : "read", item.serial, accepted,
                      cycle_count - accepted, bound));
        end
        held_io_open = still;
      end
    end
  end

  class held_tests;

    static function int plus(input string name, input int otherwise);
      int value;
      if ($value$plusargs({name, "=%d"}, value)) return value;
      return otherwise;
    endfunction

    // a few sets of every bank, more lines in each than the small classes hold
    static function void make_pool();
      for (int bank = 0; bank < BANKS; bank++) begin
        int sets[HELD_SETS];
        for (int index = 0; index < HELD_SETS; index++) begin
          bit again;
          do begin
            sets[index] = int'($urandom_range(SETS - 1));
            again = 1'b0;
            for (int other = 0; other < index; other++) if (sets[other] == sets[index]) again = 1'b1;
          end while (again);
          for (int line = 0; line < HELD_LINES_PER_SET; line++)
            pool.push_back(unique_line(bank, sets[index]));
        end
      end
    endfunction

    // Twelve ways of a shuffled order are used, so four are never allowed to any class.
    static function void shuffle_ways();
      for (int way = 0; way < 16; way++) held_ways[way] = way;
      for (int way = 15; way > 0; way--) begin
        int other;
        int keep;
        other = int'($urandom_range(way));
        keep = held_ways[way];
        held_ways[way] = held_ways[other];
        held_ways[other] = keep;
      end
    endfunction

    // classes 0 and 1 get one and two ways, class 2 one or two, class 3 four
    static task program_partition();
      int order[HELD_USABLE_WAYS];
      int sizes[4];
      int next;
      logic [31:0] map;
      for (int index = 0; index < HELD_USABLE_WAYS; index++) order[index] = held_ways[index];
      for (int index = HELD_USABLE_WAYS - 1; index > 0; index--) begin
        int other;
        int keep;
        other = int'($urandom_range(index));
        keep = order[index];
        order[index] = order[other];
        order[other] = keep;
      end
      sizes = '{1, 2, 1 + int'($urandom_range(1)), 4};
      next = 0;
      for (int class_index = 0; class_index < 4; class_index++) begin
        held_masks[class_index] = '0;
        for (int count = 0; count < sizes[class_index]; count++) begin
          held_masks[class_index][order[next]] = 1'b1;
          next++;
        end
        held_allowed |= held_masks[class_index];
      end

      for (int source = 0; source < CORES; source++) held_class_of[source] = int'($urandom_range(3));
      held_class_of[$urandom_range(CORES - 1)] = 0;
      held_class_of[$urandom_range(CORES - 1)] = 1;
      held_class_of[CORES] = int'($urandom_range(1));
      map = '0;
      for (int source = 0; source <= CORES; source++) map |= 32'(held_class_of[source]) << (2 * source);

      csr_tests::csr_write("CLASS_MAP", map);
      csr_tests::csr_write("WAY_MASK0", 32'(held_masks[0]));
      csr_tests::csr_write("WAY_MASK1", 32'(held_masks[1]));
      csr_tests::csr_write("WAY_MASK2", 32'(held_masks[2]));
      csr_tests::csr_write("WAY_MASK3", 32'(held_masks[3]));
      csr_tests::csr_expect("CLASS_MAP", map, 32'h0003_FFFF, "class map");
      $display("HELD partition at cycle %0d: CLASS_MAP %h, WAY_MASK0 to 3 %h %h %h %h", cycle_count,
               map, held_masks[0], held_masks[1], held_masks[2], held_masks[3]);
    endtask

    // no valid way outside every mask programmed so far
    static function void check_partition(input string what);
      for (int bank = 0; bank < BANKS; bank++)
        for (int set = 0; set < SETS; set++) begin
          logic [41:0] lines[16];
          logic [DIR_BITS-1:0] dirs[16];
          logic [15:0] valid;
          logic [15:0] outside;
          tb_backdoor::set_entries(bank, set, lines, dirs, valid);
          outside = valid & ~held_allowed;
          if (outside == '0) continue;
          for (int way = 0; way < 16; way++)
            if (outside[way])
              held_fail({lines[way], 6'd0}, $sformatf(
                        "%s: bank %0d set %0d way %0d holds a line, expected only ways %h",
                        what, bank, set, way, held_allowed));
        end
    endfunction

    // memory latency and ready, and the backpressure of the cores and the I/O master
    static function void backpressure();
      for (int bank = 0; bank < BANKS; bank++) begin
        memory_knobs(bank, int'($urandom_range(80, 4)), int'($urandom_range(100, 30)),
                     1'($urandom_range(1)), 1'b0);
        wrorder_tests::write_latency(bank, int'($urandom_range(80, 4)));
      end
      for (int core = 0; core < CORES; core++) begin
        snoop_ready_pct[core] = int'($urandom_range(100, 40));
        grant_ready_pct[core] = int'($urandom_range(100, 40));
        ack_delay_max[core] = int'($urandom_range(8));
      end
      u_io.rready_pct = int'($urandom_range(100, 40));
      u_io.bready_pct = int'($urandom_range(100, 40));
    endfunction

    static function bit io_write_open(input logic [41:0] line);
      foreach (held_io_open[index])
        if (held_io_open[index].write && held_io_open[index].line == line &&
            u_io.done_cycle(held_io_open[index].serial) < 0)
          return 1'b1;
      return 1'b0;
    endfunction

    // one I/O transaction inside one pool line
    static function void io_one();
      held_io_t item;
      logic [41:0] line;
      logic [47:0] base;
      int id;
      int roll;
      line = pool[$urandom_range(pool.size() - 1)];
      if (held_mnt_busy && line == held_mnt_line) return;
      base = {line, 6'd0};
      id = int'($urandom_range(HELD_IO_IDS - 1));
      roll = int'($urandom_range(99));
      item.line = line;
      item.pushed = cycle_count;
      if (roll < 55) begin
        item.write = 1'b1;
        if (roll < 25) begin
          item.serial = io_push_write(id, base, 1, 5, IO_INCR, IO_STRB_FULL);
          held_io_full++;
        end else begin
          int size;
          int offset;
          int room;
          size = int'($urandom_range(5));
          offset = int'($urandom_range(63)) & ~((1 << size) - 1);
          room = (64 - offset) >> size;
          if (room > 4) room = 4;
          item.serial = io_push_write(id, base + 48'(offset), int'($urandom_range(room - 1)), size,
                                      IO_INCR, $urandom_range(1) != 0 ? IO_STRB_RANDOM : IO_STRB_FULL);
          held_io_partial++;
        end
      end else begin
        item.write = 1'b0;
        if (roll < 80) item.serial = io_push_read(id, base, 1, 5, IO_INCR);
        else begin
          int size;
          size = int'($urandom_range(5));
          item.serial = io_push_read(id, base + 48'(int'($urandom_range(63)) & ~((1 << size) - 1)),
                                     0, size, IO_INCR);
        end
        held_io_reads++;
      end
      held_io_open.push_back(item);
    endfunction

    static task io_driver(input int issue_pct);
      while (held_running) begin
        @(negedge clk);
        if (u_io.commands.size() == 0 && int'($urandom_range(99)) < issue_pct) io_one();
      end
    endtask

    // clean or clean and invalidate of a pool line, by address or by the set and way
    static task maint_one();
      logic [41:0] line;
      logic [47:0] addr;
      int operation;
      bit by_setway;
      int bank;
      int set;
      int way;
      bit owned;
      bit window;
      bit error;
      longint start;
      longint bound;
      logic [31:0] status;
      string what;

      line = pool[$urandom_range(pool.size() - 1)];
      operation = $urandom_range(1) != 0 ? HELD_MNT_CLEAN : HELD_MNT_CLEAN_INVALIDATE;
      by_setway = $urandom_range(1) != 0;
      bank = int'(line[1:0]);
      set = int'((line >> 2) & 42'(SETS - 1));
      way = int'($urandom_range(15));

      // a set and way operation mostly names a valid way, whose line then stands for it
      if (by_setway && $urandom_range(3) != 0) begin
        logic [41:0] lines[16];
        logic [DIR_BITS-1:0] dirs[16];
        logic [15:0] valid;
        tb_backdoor::set_entries(bank, set, lines, dirs, valid);
        if (valid != '0) begin
          do way = int'($urandom_range(15)); while (!valid[way]);
          line = lines[way];
        end
      end
      addr = {line, 6'd0};
      what = $sformatf("%s by %s of %h", csr_tests::csr_mnt_op_name(operation),
                       by_setway ? $sformatf("set and way (bank %0d set %0d way %0d)", bank, set, way) :
                       "address", addr);

      owned = 1'b0;
      for (int core = 0; core < CORES; core++)
        if (yl2_ref_l1_state(core, longint'(line)) >= ST_E) owned = 1'b1;
      held_mnt_line = line;
      held_mnt_busy = 1'b1;
      window = !by_setway && !io_write_open(line);

      if (by_setway) csr_tests::csr_mnt_start_setway(operation, bank, set, way, error);
      else csr_tests::csr_mnt_start_address(operation, addr, error);
      start = csr_mnt_start;
      if (error) begin
        held_fail(addr, $sformatf("%s: MNT_CMD refused with no operation busy", what));
        held_mnt_busy = 1'b0;
        return;
      end

      while (!irq) begin
        @(posedge clk);
        bound = held_mnt_bound();
        if (cycle_count - start > bound) begin
          held_fail(addr, $sformatf("%s started at cycle %0d not done after %0d cycles, bound %0d",
                                    what, start, cycle_count - start, bound));
          held_mnt_busy = 1'b0;
          return;
        end
      end
      if (cycle_count - start > held_mnt_longest) held_mnt_longest = cycle_count - start;

      if (window)
        yl2_ref_window_final(longint'(line), csr_tests::csr_memory_data(addr),
                             csr_tests::csr_memory_poison(addr), start, what);
      held_mnt_windows += int'(window);
      held_mnt_busy = 1'b0;
      csr_tests::csr_read("STATUS", status);
      if (status[1]) held_fail(addr, $sformatf("%s: STATUS %h busy after the done interrupt", what, status));
      csr_tests::csr_clear_status(32'h1 << CSR_IRQ_MNT_DONE);
      held_mnt_done[2 * int'(operation == HELD_MNT_CLEAN_INVALIDATE) + int'(by_setway)]++;
      if (owned && operation == HELD_MNT_CLEAN) held_mnt_owned++;
    endtask

    static task maint_driver(input int gap);
      while (held_running) begin
        int wait_cycles;
        wait_cycles = int'($urandom_range(gap));
        for (int count = 0; count < wait_cycles && held_running; count++) @(posedge clk);
        if (held_running) maint_one();
      end
    endtask

    // every request, I/O transaction and maintenance operation ends, then the idle checks
    static task drain(input string what);
      while (held_open.size() != 0 || held_io_open.size() != 0 || !u_io.idle()) @(posedge clk);
      io_tests::io_wait(32);
      check_inclusion(what);
      check_partition(what);
    endtask

    static task phase(input int cycles, input int io_pct, input int gap);
      program_partition();
      backpressure();
      held_running = 1'b1;
      random_all(1'b1);
      fork
        io_driver(io_pct);
        maint_driver(gap);
        begin
          run_cycles(cycles);
          held_running = 1'b0;
        end
      join
      random_all(1'b0);
      drain("idle point");
    endtask

    static function void expect_reached(input longint count, input string what);
      if (count == 0) held_fail('0, $sformatf("%s never reached", what));
    endfunction

    static function void report();
      int reached_bins;
      reached_bins = 0;
      foreach (held_atomics[bin]) if (held_atomics[bin] != 0) reached_bins++;
      $display("HELD pool %0d lines in %0d sets of every bank, ways ever allowed %h", pool.size(),
               HELD_SETS, held_allowed);
      $display("HELD WriteUncached full-line %0d, partial %0d, Atomic bins %0d of %0d, L1 evictions %0d",
               held_full_writes, held_partial_writes, reached_bins, HELD_ATOMIC_BINS, held_evictions);
      $display("HELD WriteUncached and Atomic misses %0d, with snoops %0d, I/O write misses %0d",
               held_core_misses, held_core_snooped, held_io_misses);
      $display("HELD I/O full-line writes %0d, partial writes %0d, reads %0d", held_io_full,
               held_io_partial, held_io_reads);
      $display("HELD clean by address %0d, by set and way %0d, clean and invalidate by address %0d, by set and way %0d",
               held_mnt_done[0], held_mnt_done[1], held_mnt_done[2], held_mnt_done[3]);
      $display("HELD cleans of an L1-owned line %0d, memory windows compared %0d", held_mnt_owned,
               held_mnt_windows);
      $display("HELD longest request %0d, I/O transaction %0d, maintenance %0d cycles",
               held_longest, held_io_longest, held_mnt_longest);
      $display("HELD bounds: request and I/O %0d, maintenance %0d cycles (A %0d R %0d S %0d W %0d)",
               held_request_bound(), held_mnt_bound(), held_a_max, held_r_max, held_s_max,
               held_w_max);

      expect_reached(held_full_writes, "full-line WriteUncached");
      expect_reached(held_partial_writes, "partial WriteUncached");
      expect_reached(longint'(reached_bins == HELD_ATOMIC_BINS), "every Atomic operation at both sizes");
      expect_reached(held_evictions, "L1 eviction");
      expect_reached(held_core_misses, "WriteUncached or Atomic miss");
      expect_reached(held_core_snooped, "WriteUncached or Atomic with snoops");
      expect_reached(held_io_full, "I/O full-line write");
      expect_reached(held_io_partial, "I/O partial write");
      expect_reached(held_io_reads, "I/O read");
      expect_reached(held_io_misses, "I/O write miss");
      for (int bin = 0; bin < 4; bin++)
        expect_reached(longint'(held_mnt_done[bin]), $sformatf("maintenance kind %0d", bin));
      expect_reached(longint'(held_mnt_owned), "clean of an L1-owned line");
      expect_reached(longint'(held_mnt_windows), "memory window after a clean by address");
    endfunction

    static task test_held_random();
      int cycles;
      int phases;
      int io_pct;
      int gap;
      cycles = plus("cycles", 32000);
      phases = plus("phases", 8);
      io_pct = plus("io_pct", 20);
      gap = plus("maint_gap", 200);
      make_pool();
      shuffle_ways();
      for (int core = 0; core < CORES; core++) begin
        issue_pct[core] = 50;
        load_pct[core] = 30;
        store_pct[core] = 25;
        evict_pct[core] = 6;
        read_uncached_pct[core] = 8;
        write_uncached_pct[core] = 16;
        atomic_pct[core] = 15;
        write_full_pct[core] = 40;
        capacity[core] = 10;
        max_outstanding[core] = HELD_OUTSTANDING;
      end
      csr_tests::csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_MNT_DONE);
      held_watch_on = 1'b1;
      for (int index = 0; index < phases; index++) phase(cycles / phases, io_pct, gap);
      report();
      csr_tests::csr_write("IRQ_ENABLE", 32'h0);
    endtask

  endclass

  `TB_TEST(held_random, held_tests::test_held_random())
