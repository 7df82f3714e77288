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


  // held_flush_release: bank 0, sets 0 to 59 and 200 to 259 dirty, 32 misses that take the
  // writeback entries, 28 that park on them, and the WriteUncached miss of line L in set 100
  localparam int HELD_RELEASE_WALK_SETS = 60;
  localparam int HELD_RELEASE_VICTIM_SET = 200;
  localparam int HELD_RELEASE_TAKEN = 32;
  localparam int HELD_RELEASE_PARKED = 28;
  localparam int HELD_RELEASE_SET = 100;
  localparam int HELD_RELEASE_READ = 12;
  localparam int HELD_RELEASE_READ_L = 40;
  localparam int HELD_RELEASE_B_GAP = 12;
  localparam int HELD_RELEASE_WRITE_SLOTS = 16;
  localparam longint HELD_RELEASE_TAG = 120000;
  localparam int HELD_RELEASE_SETUP_LIMIT = 4000;
  localparam int HELD_RELEASE_SETTLE = 200;
  localparam int HELD_RELEASE_WAKE_WINDOW = 20 * HELD_RELEASE_B_GAP;
  localparam int HELD_RELEASE_WATCH = 40000;
  localparam int HELD_RELEASE_FLUSH_LIMIT = 200000;

  // Bound from the last R beat of L to the grant of its WriteUncached. The entry is held within
  // the 34-cycle retirement bound, and the replay is then chosen within 36 cycles in which T0
  // takes a lookup from the input queue or could. The walk takes T0 at most every other cycle, so
  // those 36 cycles span at most 72. The replay is performed three cycles after its choice, and
  // its grant takes at most the two-beat WriteUncached hit figure (12) from there.
  // On top come the cycles in which the pipeline can take no lookup at all (a sub-bank queue
  // nearly full, completion writes holding T0, or the bubble for a dataless grant held off its
  // lane) and the waits the retirement bound leaves out.
  // The walk reads a dirty line and invalidates a way every 12 cycles here, and 128 cycles are
  // allowed for them, about as many again as the figures above.
  localparam int HELD_RELEASE_HOLD = 34;
  localparam int HELD_RELEASE_REPLAY = 36;
  localparam int HELD_RELEASE_SHARE = 2;
  localparam int HELD_RELEASE_PERFORM = 3;
  localparam int HELD_RELEASE_GRANT = 12;
  localparam int HELD_RELEASE_STALLS = 128;

  bit held_release_on = 1'b0;
  logic [41:0] held_release_line;
  longint held_release_accept = -1;
  longint held_release_ar = -1;
  logic [4:0] held_release_id;
  longint held_release_r_last = -1;
  longint held_release_grant = -1;
  int held_release_reads = 0;

  always @(posedge clk) begin
    if (rst_n && held_release_on) begin
      for (int core = 1; core < CORES; core++)
        if (core_req_valid[core] && core_req_ready[core] &&
            core_req_opcode[core*4+:4] == OPC_READ_SHARED)
          held_release_reads++;
      if (held_release_accept < 0 && core_req_valid[0] && core_req_ready[0] &&
          core_req_opcode[0+:4] == OPC_WRITE_UNCACHED && core_req_addr[6+:42] == held_release_line)
        held_release_accept = cycle_count;

      // the read of L and its last beat
      if (held_release_ar < 0 && m_axi_arvalid[0] && m_axi_arready[0] &&
          m_axi_araddr[6+:42] == held_release_line) begin
        held_release_ar = cycle_count;
        held_release_id = m_axi_arid[0+:5];
      end
      if (held_release_ar >= 0 && held_release_r_last < 0 && m_axi_rvalid[0] && m_axi_rready[0] &&
          m_axi_rlast[0] && m_axi_rid[0+:5] == held_release_id)
        held_release_r_last = cycle_count;

      if (held_release_grant < 0 && core_gnt_valid[0] && core_gnt_ready[0] && core_gnt_last[0] &&
          core_gnt_line[0+:42] == held_release_line && core_gnt_opcode[0+:4] == OPC_WRITE_UNCACHED)
        held_release_grant = cycle_count;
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


    // held_flush_release

    static function int release_set(input int index);
      return index < HELD_RELEASE_WALK_SETS ? index :
          HELD_RELEASE_VICTIM_SET + index - HELD_RELEASE_WALK_SETS;
    endfunction

    // ways of the set that are not valid, dirty and free of L1 copies
    static function int release_not_dirty(input int set);
      logic [41:0] lines[16];
      logic [DIR_BITS-1:0] dirs[16];
      logic [15:0] valid;
      int count;
      tb_backdoor::set_entries(0, set, lines, dirs, valid);
      count = 0;
      for (int way = 0; way < 16; way++)
        if (!valid[way] || !dirs[way][2] || dirs[way][10:3] != '0 || dirs[way][14]) count++;
      return count;
    endfunction

    static function int release_dirty_left();
      int count;
      count = 0;
      for (int set = 0; set < HELD_RELEASE_WALK_SETS; set++) count += 16 - release_not_dirty(set);
      return count;
    endfunction

    static function int release_held(input logic [41:0] lines[], input int first_core);
      int count;
      count = 0;
      foreach (lines[index])
        if (yl2_ref_l1_state(first_core + index % (CORES - 1), longint'(lines[index])) != ST_I)
          count++;
      return count;
    endfunction

    static function void release_memory(input bit hold, input int gap, input int latency);
      memory_hold_b(0, hold);
      gen_mem[0].u_mem.b_gap = gap;
      wrorder_tests::write_latency(0, latency);
    endfunction

    // Memory reads take 12 cycles (40 for L) and writes are taken at once, their B held until
    // FLUSH_CMD and then answered one every 12 cycles.
    static task test_held_flush_release();
      logic [41:0] taken[];
      logic [41:0] parked[];
      logic [41:0] line;
      logic [31:0] unused;
      logic [31:0] status;
      logic [31:0] irq_status;
      longint tag;
      longint since;
      longint start;
      longint done;
      longint bound;
      longint parks;
      longint keep_hang;
      int allowed;
      int not_dirty;
      int granted;
      int dirty_left;
      int parked_left;
      bit snapped;
      bit error;
      string what;
      string problems[$];

      what = "held WriteUncached under flush-all";
      if (SETS < 512) begin
        held_fail('0, $sformatf("%s needs 512 sets, build has %0d", what, SETS));
        return;
      end
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, HELD_RELEASE_READ, 100, 1'b0, 1'b0);
      tag = HELD_RELEASE_TAG;

      // sets 0 to 59 and 200 to 259 full of lines dirty in the L2 alone
      /*verilator unroll_disable*/
      for (int way = 0; way < 16; way++) begin
        /*verilator unroll_disable*/
        for (int index = 0; index < 2 * HELD_RELEASE_WALK_SETS; index++) begin
          push_write((way + index) % CORES, {make_line(0, release_set(index), tag, SET_BITS), 6'd0},
                     '1, 1'b1);
          tag++;
        end
      end
      wait_idle(64);
      not_dirty = 0;
      for (int index = 0; index < 2 * HELD_RELEASE_WALK_SETS; index++)
        not_dirty += release_not_dirty(release_set(index));
      $display("HELD release: %0d sets of bank 0 filled by cycle %0d, %0d ways not dirty in the L2 alone",
               2 * HELD_RELEASE_WALK_SETS, cycle_count, not_dirty);
      if (not_dirty != 0) begin
        held_fail('0, $sformatf("%s set-up: %0d ways of the dirty sets not valid and dirty without L1 copies",
                                what, not_dirty));
        return;
      end

      // 32 misses whose dirty victims take every writeback entry, their B held
      // the parked misses wait for the walk over sets 0 to 59, 960 writes 12 cycles apart
      keep_hang = hang_cycles;
      hang_cycles = 2 * HELD_RELEASE_WATCH;
      release_memory(1'b1, 0, HELD_RELEASE_B_GAP);
      held_release_on = 1'b1;
      taken = new[HELD_RELEASE_TAKEN];
      foreach (taken[index]) begin
        taken[index] = make_line(0, HELD_RELEASE_VICTIM_SET + index, tag, SET_BITS);
        tag++;
        push(1 + index % (CORES - 1), CMD_LOAD, {taken[index], 6'd0});
      end
      since = cycle_count;
      granted = 0;
      while (cycle_count < since + longint'(HELD_RELEASE_SETUP_LIMIT) &&
             (granted < HELD_RELEASE_TAKEN ||
              gen_mem[0].u_mem.writes_outstanding < HELD_RELEASE_WRITE_SLOTS)) begin
        @(negedge clk);
        granted = release_held(taken, 1);
      end
      $display("HELD release: %0d of %0d misses with dirty victims granted, %0d writes held at bank 0 by cycle %0d",
               granted, HELD_RELEASE_TAKEN, gen_mem[0].u_mem.writes_outstanding, cycle_count);
      if (granted < HELD_RELEASE_TAKEN || gen_mem[0].u_mem.writes_outstanding != HELD_RELEASE_WRITE_SLOTS)
        problems.push_back($sformatf("set-up: %0d of %0d misses granted and %0d writes outstanding within %0d cycles, expected all and %0d",
                                     granted, HELD_RELEASE_TAKEN, gen_mem[0].u_mem.writes_outstanding,
                                     HELD_RELEASE_SETUP_LIMIT, HELD_RELEASE_WRITE_SLOTS));

      // 28 misses that find no writeback entry
      held_release_reads = 0;
      parked = new[HELD_RELEASE_PARKED];
      foreach (parked[index]) begin
        parked[index] = make_line(0, HELD_RELEASE_VICTIM_SET + HELD_RELEASE_TAKEN + index, tag,
                                  SET_BITS);
        tag++;
        push(1 + index % (CORES - 1), CMD_LOAD, {parked[index], 6'd0});
      end
      since = cycle_count;
      while (cycle_count < since + longint'(HELD_RELEASE_SETUP_LIMIT) &&
             held_release_reads < HELD_RELEASE_PARKED)
        @(negedge clk);
      run_cycles(HELD_RELEASE_SETTLE);
      parked_left = HELD_RELEASE_PARKED - release_held(parked, 1);
      $display("HELD release: %0d of %0d further misses accepted, %0d not granted at cycle %0d",
               held_release_reads, HELD_RELEASE_PARKED, parked_left, cycle_count);
      if (held_release_reads != HELD_RELEASE_PARKED || parked_left != HELD_RELEASE_PARKED)
        problems.push_back($sformatf("set-up: %0d of %0d further misses accepted and %0d granted, expected all accepted and none granted",
                                     held_release_reads, HELD_RELEASE_PARKED,
                                     HELD_RELEASE_PARKED - parked_left));
      csr_tests::csr_clear_counters();
      csr_tests::csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_FLUSH_DONE);

      // the WriteUncached miss of L, then flush-all while L is read
      line = make_line(0, HELD_RELEASE_SET, tag, SET_BITS);
      tag++;
      held_release_line = line;
      gen_mem[0].u_mem.line_read_latency(line, HELD_RELEASE_READ_L);
      push_write(0, {line, 6'd0}, '1, 1'b1);
      since = cycle_count;
      while (cycle_count < since + longint'(HELD_RELEASE_SETUP_LIMIT) && held_release_ar < 0)
        @(negedge clk);
      if (held_release_ar < 0 || problems.size() != 0) begin
        if (held_release_ar < 0)
          problems.push_back($sformatf("set-up: no read of L within %0d cycles", HELD_RELEASE_SETUP_LIMIT));
        foreach (problems[index]) held_fail({line, 6'd0}, {what, ": ", problems[index]});
        release_memory(1'b0, 0, 20);
        hang_cycles = keep_hang;
        return;
      end
      csr_tests::csr_access(1'b1, csr_tests::csr_off("FLUSH_CMD"), 32'h1, 4'hF, unused, error);
      start = cycle_count;
      release_memory(1'b0, HELD_RELEASE_B_GAP, HELD_RELEASE_B_GAP);
      if (error) problems.push_back("FLUSH_CMD refused while idle");
      csr_tests::csr_read("STATUS", status);
      if (!status[2]) problems.push_back($sformatf("STATUS %h not busy right after FLUSH_CMD", status));

      // the grant of L and where the walk and the parked misses were then, and the parks of the
      // first 20 write responses of the walk
      snapped = 1'b0;
      parks = -1;
      dirty_left = -1;
      parked_left = -1;
      while (cycle_count < start + longint'(HELD_RELEASE_WATCH) && (!snapped || parks < 0)) begin
        @(negedge clk);
        if (!snapped && held_release_grant >= 0) begin
          dirty_left = release_dirty_left();
          parked_left = HELD_RELEASE_PARKED - release_held(parked, 1);
          snapped = 1'b1;
        end
        if (parks < 0 && cycle_count >= start + longint'(HELD_RELEASE_WAKE_WINDOW))
          csr_tests::csr_counter(0, CSR_EV_PARK, parks);
      end
      allowed = HELD_RELEASE_HOLD + HELD_RELEASE_SHARE * HELD_RELEASE_REPLAY + HELD_RELEASE_PERFORM +
          HELD_RELEASE_GRANT + HELD_RELEASE_STALLS;
      bound = longint'(allowed);
      $display("HELD release of %h: accepted at cycle %0d, read at %0d, last R beat at %0d, FLUSH_CMD at %0d, granted at %0d, %0d cycles after the last R beat, bound %0d",
               {line, 6'd0}, held_release_accept, held_release_ar, held_release_r_last, start,
               held_release_grant, held_release_grant - held_release_r_last, bound);
      $display("HELD release: at the grant %0d dirty lines left in sets 0 to %0d, %0d of %0d misses still parked, %0d parks in bank 0 from the parked set-up to %0d cycles after FLUSH_CMD",
               dirty_left, HELD_RELEASE_WALK_SETS - 1, parked_left, HELD_RELEASE_PARKED, parks,
               HELD_RELEASE_WAKE_WINDOW);
      if (held_release_r_last < 0)
        problems.push_back($sformatf("no last R beat of L by cycle %0d", cycle_count));
      else if (held_release_grant < 0)
        problems.push_back($sformatf("WriteUncached of L not granted by cycle %0d, %0d cycles after the last R beat at cycle %0d, bound %0d",
                                     cycle_count, cycle_count - held_release_r_last,
                                     held_release_r_last, bound));
      else if (held_release_grant - held_release_r_last > bound)
        problems.push_back($sformatf("WriteUncached of L granted at cycle %0d, %0d cycles after the last R beat at cycle %0d, bound %0d",
                                     held_release_grant, held_release_grant - held_release_r_last,
                                     held_release_r_last, bound));
      else begin
        // the grant came while the walk and the parked misses still wanted writeback entries
        if (held_release_r_last <= start)
          problems.push_back($sformatf("last R beat of L at cycle %0d, before FLUSH_CMD at %0d",
                                       held_release_r_last, start));
        if (dirty_left == 0)
          problems.push_back($sformatf("no dirty line left in sets 0 to %0d at the grant of L, walk not ahead of set %0d",
                                       HELD_RELEASE_WALK_SETS - 1, HELD_RELEASE_SET));
        if (parked_left == 0)
          problems.push_back("every parked miss granted before L");
        if (parks < longint'(HELD_RELEASE_PARKED))
          problems.push_back($sformatf("%0d parks in bank 0 within %0d cycles of FLUSH_CMD, the parked misses were not woken again",
                                       parks, HELD_RELEASE_WAKE_WINDOW));
      end

      // flush-all done, every write answered
      done = -1;
      while (done < 0 && cycle_count < start + longint'(HELD_RELEASE_FLUSH_LIMIT)) begin
        @(negedge clk);
        if (irq) done = cycle_count;
      end
      csr_tests::csr_read("STATUS", status);
      csr_tests::csr_read("IRQ_STATUS", irq_status);
      $display("HELD release: flush-all from cycle %0d done at %0d, STATUS %h, IRQ_STATUS %h",
               start, done, status, irq_status);
      if (done < 0)
        problems.push_back($sformatf("flush-all not done within %0d cycles of FLUSH_CMD (STATUS %h, IRQ_STATUS %h)",
                                     HELD_RELEASE_FLUSH_LIMIT, status, irq_status));
      else if ((irq_status & 32'h7F) != (32'h1 << CSR_IRQ_FLUSH_DONE) || (status & 32'h7) != 32'h1)
        problems.push_back($sformatf("after flush-all STATUS %h and IRQ_STATUS %h, expected 1 and %h",
                                     status, irq_status, 32'h1 << CSR_IRQ_FLUSH_DONE));
      if (done >= 0 && !gen_mem[0].u_mem.idle())
        problems.push_back($sformatf("flush-all done at cycle %0d with %0d writes of bank 0 unanswered",
                                     done, gen_mem[0].u_mem.writes_outstanding));
      csr_tests::csr_clear_status(32'h1 << CSR_IRQ_FLUSH_DONE);
      csr_tests::csr_write("IRQ_ENABLE", 32'h0);
      @(negedge clk);
      if (irq) problems.push_back("irq still high after clearing the flush-all done bit");

      foreach (problems[index]) yl2_ref_fail(-1, longint'({line, 6'd0}), {what, ": ", problems[index]});
      held_release_on = 1'b0;
      release_memory(1'b0, 0, 20);
      gen_mem[0].u_mem.line_read_latency(line, 0);
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 20, 100, 1'b0, 1'b0);
      wait_idle(32);
      hang_cycles = keep_hang;

      // memory holds every line at a value of its window from FLUSH_CMD on
      if (done >= 0)
        for (int index = 0; index < yl2_ref_line_count(); index++) begin
          logic [47:0] addr;
          addr = {42'(yl2_ref_line_at(index)), 6'd0};
          yl2_ref_window_final(longint'(addr[47:6]), csr_tests::csr_memory_data(addr),
                               csr_tests::csr_memory_poison(addr), start, "memory after flush-all");
        end
    endtask
  endclass

  `TB_TEST(held_random, held_tests::test_held_random())
  `TB_TEST(held_flush_release, held_tests::test_held_flush_release())
