  localparam logic [1:0] IO_FIXED = 2'd0;
  localparam logic [1:0] IO_INCR = 2'd1;
  localparam logic [1:0] IO_WRAP = 2'd2;
  localparam logic [1:0] IO_OKAY = 2'd0;
  localparam logic [1:0] IO_SLVERR = 2'd2;
  localparam logic [1:0] IO_DECERR = 2'd3;
  localparam int IO_STRB_FULL = 0;
  localparam int IO_STRB_RANDOM = 1;
  localparam int IO_STRB_NONE = 2;
  localparam int IO_WAIT_LIMIT = 200_000;

  longint io_next_page = 0;

  // an I/O read and write held from the release are accepted when ready first rises
  longint io_first_arready;
  longint io_first_awready;
  bit io_track_first = 1'b0;

  always @(posedge clk) begin
    if (io_track_first && rst_n) begin
      if (io_first_arready < 0 && s_axi_arready) io_first_arready = cycle_count;
      if (io_first_awready < 0 && s_axi_awready) io_first_awready = cycle_count;
    end
  end

  class io_tests;

    // a fresh 4 KiB page, far from the lines of the other tests
    static function logic [47:0] io_page();
      io_next_page++;
      return 48'h0000_8000_0000 + 48'(io_next_page) * 48'h1000;
    endfunction

    static task io_wait(input int quiet);
      int count;
      repeat (2) @(posedge clk);
      count = 0;
      while (!u_io.idle() && count < IO_WAIT_LIMIT) begin
        @(posedge clk);
        count++;
      end
      if (!u_io.idle()) begin
        yl2_ref_fail(8, 0, $sformatf("I/O port not idle after %0d cycles", IO_WAIT_LIMIT));
        u_io.dump();
      end
      wait_idle(quiet);
    endtask

    static task io_checkpoint();
      bit io_on;
      io_on = u_io.random_on;
      u_io.random_on = 1'b0;
      random_all(1'b0);
      io_wait(32);
      check_inclusion("idle point");
      random_all(1'b1);
      u_io.random_on = io_on;
    endtask

    static function logic [63:0] io_initial_word(input logic [47:0] addr);
      return {16'hC0DE, addr[47:3], 3'd0};
    endfunction

    // two-beat read of a whole line against a value known to the test
    static function void io_expect_line(input int serial, input logic [47:0] addr,
                                        input logic [511:0] expected, input string what);
      if (u_io.beat_count(serial) != 2) begin
        yl2_ref_fail(8, longint'(addr), $sformatf("%s: %0d read beats, expected 2", what,
                                                  u_io.beat_count(serial)));
        return;
      end
      for (int beat = 0; beat < 2; beat++) begin
        if (u_io.response(serial, beat) != IO_OKAY)
          yl2_ref_fail(8, longint'(addr), $sformatf("%s: beat %0d rresp %0d", what, beat,
                                                    u_io.response(serial, beat)));
        for (int word = 0; word < 4; word++)
        if (u_io.read_data(serial, beat)[64*word+:64] != expected[256*beat+64*word+:64])
          yl2_ref_fail(8, longint'({addr[47:6], 6'(32 * beat + 8 * word)}), $sformatf(
                       "%s: word %h, expected %h", what, u_io.read_data(serial, beat)[64*word+:64],
                       expected[256*beat+64*word+:64]));
      end
    endfunction

    static function logic [511:0] io_memory_line(input logic [47:0] addr);
      logic [511:0] value;
      for (int word = 0; word < 8; word++)
        value[64*word+:64] = io_initial_word({addr[47:6], 3'(word), 3'd0});
      return value;
    endfunction

    static function void io_expect_l1(input int core, input logic [47:0] addr, input int state,
                                      input string what);
      int model_state;
      int held;
      model_state = yl2_ref_l1_state(core, longint'(addr[47:6]));
      held = ST_I;
      case (core)
        0: if (gen_l1[0].u_l1.model.lines.exists(addr[47:6])) held = int'(gen_l1[0].u_l1.model.lines[addr[47:6]].state);
        1: if (gen_l1[1].u_l1.model.lines.exists(addr[47:6])) held = int'(gen_l1[1].u_l1.model.lines[addr[47:6]].state);
        2: if (gen_l1[2].u_l1.model.lines.exists(addr[47:6])) held = int'(gen_l1[2].u_l1.model.lines[addr[47:6]].state);
        3: if (gen_l1[3].u_l1.model.lines.exists(addr[47:6])) held = int'(gen_l1[3].u_l1.model.lines[addr[47:6]].state);
        4: if (gen_l1[4].u_l1.model.lines.exists(addr[47:6])) held = int'(gen_l1[4].u_l1.model.lines[addr[47:6]].state);
        5: if (gen_l1[5].u_l1.model.lines.exists(addr[47:6])) held = int'(gen_l1[5].u_l1.model.lines[addr[47:6]].state);
        6: if (gen_l1[6].u_l1.model.lines.exists(addr[47:6])) held = int'(gen_l1[6].u_l1.model.lines[addr[47:6]].state);
        default: if (gen_l1[7].u_l1.model.lines.exists(addr[47:6])) held = int'(gen_l1[7].u_l1.model.lines[addr[47:6]].state);
      endcase
      if (model_state != state || held != state)
        yl2_ref_fail(core, longint'(addr), $sformatf(
                     "%s: core %0d holds state %0d (reference %0d), expected %0d", what, core, held,
                     model_state, state));
    endfunction

    static function logic [511:0] io_l1_data(input int core, input logic [41:0] line);
      case (core)
        0: return gen_l1[0].u_l1.model.lines.exists(line) ? gen_l1[0].u_l1.model.lines[line].data : 'x;
        1: return gen_l1[1].u_l1.model.lines.exists(line) ? gen_l1[1].u_l1.model.lines[line].data : 'x;
        2: return gen_l1[2].u_l1.model.lines.exists(line) ? gen_l1[2].u_l1.model.lines[line].data : 'x;
        default: return gen_l1[3].u_l1.model.lines.exists(line) ? gen_l1[3].u_l1.model.lines[line].data : 'x;
      endcase
    endfunction

    static function void io_expect_absent(input logic [47:0] addr, input string what);
      int way;
      logic [DIR_BITS-1:0] dir;
      if (backdoor_on && dir_lookup(addr[47:6], way, dir))
        yl2_ref_fail(8, longint'(addr), $sformatf("%s: line allocated in way %0d", what, way));
    endfunction

    // I/O reads of a line in every directory state
    static task test_io_read_states();
      for (int shape = 0; shape < 2; shape++)
        for (int setup = SETUP_MISS; setup <= SETUP_OWNER_M; setup++) begin
          logic [47:0] addr;
          logic [511:0] owner;
          string what;
          int serial;
          addr = fresh_address(0);
          addr[5:0] = 6'd0;
          what = $sformatf("I/O read, set-up %0d, shape %0d", setup, shape);
          setup_line(addr, setup);
          owner = io_l1_data(1, addr[47:6]);
          if (shape == 0) serial = io_push_read(setup, addr, 1, 5, IO_INCR);
          else serial = io_push_read(setup, addr + 48'd36, 7, 2, IO_WRAP);
          io_wait(20);

          case (setup)
            SETUP_MISS: begin
              io_expect_absent(addr, what);
              if (shape == 0) io_expect_line(serial, addr, io_memory_line(addr), what);
            end
            SETUP_CLEAN: begin
              check_dir(addr, 8'b0, NONE, 0, what);
              if (shape == 0) io_expect_line(serial, addr, io_memory_line(addr), what);
            end
            SETUP_DIRTY: check_dir(addr, 8'b0, NONE, 1, what);
            SETUP_OTHERS: begin
              check_dir(addr, 8'b0000_0110, NONE, 0, what);
              io_expect_l1(1, addr, ST_S, what);
              io_expect_l1(2, addr, ST_S, what);
            end
            SETUP_OWNER_E: begin
              check_dir(addr, 8'b0000_0010, NONE, 0, what);
              io_expect_l1(1, addr, ST_S, what);
            end
            default: begin
              check_dir(addr, 8'b0000_0010, NONE, 1, what);
              io_expect_l1(1, addr, ST_S, what);
              if (shape == 0) io_expect_line(serial, addr, owner, what);
            end
          endcase

          // the line once more from a core, and from the I/O port after the core
          push(3, CMD_READ_UNCACHED, addr);
          wait_idle(20);
          void'(io_push_read(0, addr, 0, 5, IO_INCR));
          io_wait(20);
        end

      // a read miss that crosses lines allocates none of them
      begin
        logic [47:0] base;
        base = io_page();
        void'(io_push_read(2, base + 48'd20, 63, 4, IO_INCR));
        io_wait(20);
        for (int line = 0; line < 17; line++)
          io_expect_absent(base + 48'(64 * line), "I/O read miss over 17 lines");
      end
    endtask

    // line after an I/O write: no copy in any L1, present and dirty in the L2
    static task io_expect_written(input logic [47:0] addr, input logic [511:0] expected,
                                  input string what);
      int serial;
      check_dir(addr, 8'b0, NONE, 1, what);
      for (int core = 0; core < CORES; core++) io_expect_l1(core, addr, ST_I, what);
      serial = io_push_read(1, addr, 1, 5, IO_INCR);
      io_wait(20);
      io_expect_line(serial, addr, expected, what);
    endtask

    static function logic [511:0] io_merge(input logic [511:0] prior, input int serial);
      logic [511:0] value;
      logic [511:0] bytes;
      logic [63:0] mask;
      value = prior;
      for (int index = 0; index < u_io.line_count(serial); index++) begin
        bytes = u_io.line_bytes(serial, index);
        mask = u_io.line_mask(serial, index);
        for (int offset = 0; offset < 64; offset++)
        if (mask[offset]) value[8*offset+:8] = bytes[8*offset+:8];
      end
      return value;
    endfunction

    // full-line writes invalidate every copy, partial writes merge into the owner's data
    static task test_io_write_states();
      for (int kind = 0; kind < 3; kind++)
        for (int setup = SETUP_MISS; setup <= SETUP_OWNER_M + 1; setup++) begin
          logic [47:0] addr;
          logic [511:0] prior;
          string what;
          int serial;
          addr = fresh_address(0);
          addr[5:0] = 6'd0;
          what = $sformatf("I/O write %0d, set-up %0d", kind, setup);

          // one past the last set-up is a line shared by five cores
          if (setup <= SETUP_OWNER_M) setup_line(addr, setup);
          else begin
            for (int core = 1; core <= 5; core++) push(core, CMD_LOAD, addr);
            wait_idle(20);
            check_dir(addr, 8'b0011_1110, NONE, 0, "line shared by five cores");
          end

          // the value the write lands on, from the owner, the L2 or memory
          prior = io_memory_line(addr);
          begin
            int way;
            logic [DIR_BITS-1:0] dir;
            if (dir_lookup(addr[47:6], way, dir)) prior = data_line(addr[47:6], way);
          end
          if (setup == SETUP_OWNER_M) prior = io_l1_data(1, addr[47:6]);
          case (kind)
            0: serial = io_push_write(kind, addr, 1, 5, IO_INCR, IO_STRB_FULL);
            1: serial = io_push_write(kind, addr, 1, 5, IO_INCR, IO_STRB_RANDOM);
            default: serial = io_push_write(kind, addr + 48'd3, 20, 1, IO_INCR, IO_STRB_RANDOM);
          endcase
          io_wait(20);
          io_expect_written(addr, io_merge(prior, serial), what);
        end

      // several stores of the owner, then a partial write, checked byte by byte
      for (int round = 0; round < 6; round++) begin
        logic [47:0] addr;
        logic [511:0] owner;
        int serial;
        addr = fresh_address(0);
        addr[5:0] = 6'd0;
        for (int word = 0; word < 8; word += 1 + round % 3)
          push(1 + round % 3, CMD_STORE, {addr[47:6], 3'(word), 3'd0});
        wait_idle(20);
        owner = io_l1_data(1 + round % 3, addr[47:6]);
        case (round % 3)
          0: serial = io_push_write(4, addr + 48'd8, 3, 3, IO_INCR, IO_STRB_RANDOM);
          1: serial = io_push_write(4, addr + 48'd32, 1, 5, IO_WRAP, IO_STRB_RANDOM);
          default: serial = io_push_write(4, addr + 48'd17, 6, 0, IO_FIXED, IO_STRB_FULL);
        endcase
        io_wait(20);
        io_expect_l1(1 + round % 3, addr, ST_I, "owner after a partial I/O write");
        io_expect_written(addr, io_merge(owner, serial), "partial I/O write over an owner in M");
      end
    endtask

    // bursts of every type, length class, size and alignment, written and read back
    static task test_io_bursts();
      int sizes[4] = '{0, 2, 3, 5};
      int lengths[7] = '{0, 1, 3, 7, 15, 100, 255};
      logic [47:0] used[$];
      u_io.rready_pct = 60;
      u_io.bready_pct = 60;
      u_io.w_pct = 70;
      for (int burst = 0; burst < 3; burst++)
        for (int length = 0; length < 7; length++)
          for (int size = 0; size < 4; size++)
            for (int offset = 0; offset < 2; offset++) begin
              logic [47:0] addr;
              int len;
              int id;
              len = lengths[length];
              if (burst == int'(IO_WRAP) && (length == 0 || length > 4)) continue;
              if (burst == int'(IO_WRAP) && offset != 0) continue;
              id = offset * (64 * (length + 1) + 13) % 2048;
              addr = io_page() + 48'(id);
              if (burst == int'(IO_WRAP)) addr = addr & ~48'((1 << sizes[size]) - 1);
              if (u_io.is_illegal(addr, 8'(len), 3'(sizes[size]), 2'(burst))) addr[11:0] = 12'(offset * 5);
              if (u_io.is_illegal(addr, 8'(len), 3'(sizes[size]), 2'(burst))) continue;
              used.push_back(addr);
              id = (burst * 7 + length + size) % 16;
              void'(io_push_write(id, addr, len, sizes[size], 2'(burst), IO_STRB_RANDOM));
              void'(io_push_read(id, addr, len, sizes[size], 2'(burst)));
              void'(io_push_read((id + 1) % 16, {addr[47:6], 6'd0}, 3, 5, IO_INCR));
              if (length % 2 == 0) io_wait(4);
            end
      io_wait(20);

      // the same lines from the cores
      foreach (used[i])
        if (i % 5 == 0) begin
          push(i % CORES, CMD_LOAD, used[i]);
          push((i + 1) % CORES, CMD_READ_UNCACHED, used[i] + 48'h40);
        end
      wait_idle(20);
    endtask

    // same-ID order with the lines of one ID spread over fast and slow banks
    static task test_io_order();
      int cycles;
      if (!$value$plusargs("cycles=%d", cycles)) cycles = 12000;
      memory_knobs(0, 400, 100, 1'b1, 1'b0);
      memory_knobs(1, 20, 100, 1'b1, 1'b0);
      memory_knobs(2, 120, 70, 1'b1, 1'b0);
      memory_knobs(3, 40, 90, 1'b1, 1'b0);

      // hits in banks 1 to 3 queued behind misses in bank 0
      for (int round = 0; round < 8; round++) begin
        logic [47:0] page;
        page = io_page();
        for (int line = 1; line < 4; line++)
          void'(io_push_write(round % 4, page + 48'(64 * line), 1, 5, IO_INCR, IO_STRB_FULL));
        io_wait(8);
        for (int id = 0; id < 4; id++) begin
          int hit;
          int miss;
          int other;
          hit = 64 * (1 + id % 3);
          miss = 1024 + 256 * id + 9;
          other = 64 * (1 + (id + 1) % 3);
          void'(io_push_read(id, page + 48'(id), 0, 0, IO_INCR));
          void'(io_push_read(id, page + 48'(hit), 1, 5, IO_INCR));
          void'(io_push_write(id, page + 48'(miss), 0, 2, IO_INCR, IO_STRB_FULL));
          void'(io_push_write(id, page + 48'(other), 1, 5, IO_WRAP, IO_STRB_RANDOM));
        end
        io_wait(8);
      end

      // random bursts on several IDs with backpressure
      for (int region = 0; region < 16; region++) u_io.regions.push_back(io_page());
      u_io.id_count = 3;
      u_io.max_reads = 12;
      u_io.max_writes = 8;
      u_io.issue_pct = 60;
      u_io.rready_pct = 50;
      u_io.bready_pct = 50;
      u_io.aw_pct = 60;
      u_io.w_pct = 60;
      u_io.random_on = 1'b1;
      run_cycles(cycles);
      u_io.random_on = 1'b0;
      io_wait(20);
      u_io.report();
    endtask

    // illegal bursts: error responses, zero data and no effect
    static task test_io_illegal();
      logic [47:0] page;
      logic [47:0] next;
      int serial[$];
      page = io_page();
      next = io_page();
      for (int line = 0; line < 4; line++) begin
        void'(io_push_write(0, page + 48'h40 * 48'(line), 1, 5, IO_INCR, IO_STRB_FULL));
        void'(io_push_write(0, page + 48'hFC0 - 48'h40 * 48'(line), 1, 5, IO_INCR, IO_STRB_FULL));
      end
      io_wait(20);

      for (int write = 0; write < 2; write++) begin
        for (int kind = 0; kind < 9; kind++) begin
          logic [47:0] addr;
          int len;
          int size;
          logic [1:0] burst;
          case (kind)
            0: begin addr = page; len = 1; size = 6; burst = IO_INCR; end
            1: begin addr = page + 48'h40; len = 0; size = 7; burst = IO_FIXED; end
            2: begin addr = page; len = 2; size = 5; burst = IO_WRAP; end
            3: begin addr = page + 48'h80; len = 5; size = 3; burst = IO_WRAP; end
            4: begin addr = page; len = 31; size = 2; burst = IO_WRAP; end
            5: begin addr = page + 48'h41; len = 3; size = 2; burst = IO_WRAP; end
            6: begin addr = page + 48'hFE0; len = 1; size = 5; burst = IO_INCR; end
            7: begin addr = page + 48'hFF0; len = 255; size = 0; burst = IO_INCR; end
            default: begin addr = page + 48'h29; len = 127; size = 5; burst = IO_INCR; end
          endcase
          if (!u_io.is_illegal(addr, 8'(len), 3'(size), burst))
            yl2_ref_fail(8, longint'(addr), $sformatf("illegal burst %0d not seen as illegal", kind));

          // a legal read of the same ID on either side keeps its place
          void'(io_push_read(5, page, 1, 5, IO_INCR));
          if (write != 0) serial.push_back(io_push_write(5, addr, len, size, burst, IO_STRB_FULL));
          else serial.push_back(io_push_read(5, addr, len, size, burst));
          void'(io_push_write(5, page + 48'h100 + 48'(kind * 64), 0, 3, IO_INCR, IO_STRB_FULL));
          io_wait(8);
        end
      end
      io_wait(20);

      // nothing written, checked by the model on reads of both pages
      void'(io_push_read(6, page, 127, 5, IO_INCR));
      void'(io_push_read(6, next, 3, 5, IO_INCR));
      io_wait(20);
      foreach (serial[i])
      if (!u_io.is_done(serial[i]))
        yl2_ref_fail(8, 0, $sformatf("illegal burst serial %0d not completed", serial[i]));
    endtask

    // pool of contiguous regions shared by the cores and the I/O port
    static function void io_regions(input int count, input int lines, input bit same_sets);
      for (int region = 0; region < count; region++) begin
        logic [47:0] base;
        if (same_sets) base = {make_line(0, 0, longint'(region) + 40000, SET_BITS), 6'd0};
        else base = io_page() + 48'(region % 4) * 48'h100;
        u_io.regions.push_back(base);
        for (int line = 0; line < lines; line++) pool.push_back(base[47:6] + 42'(line));
      end
      u_io.region_bytes = 64 * lines;
    endfunction

    static task test_io_random(input int regions, input int lines, input bit same_sets,
                               input int capacity_lines);
      int cycles;
      if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
      random_tests::knobs(same_sets ? 0 : 80);
      io_regions(regions, lines, same_sets);
      random_pool(64, same_sets ? 2 : 0);
      for (int core = 0; core < CORES; core++) begin
        issue_pct[core] = 50;
        snoop_ready_pct[core] = 70;
        grant_ready_pct[core] = 70;
        ack_delay_max[core] = 4;
        capacity[core] = capacity_lines;
      end
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 20 + 15 * bank, 80, 1'b1, 1'b0);
      u_io.id_count = 6;
      u_io.issue_pct = 25;
      u_io.rready_pct = 70;
      u_io.bready_pct = 70;
      u_io.illegal_pct = 3;
      u_io.long_pct = 8;
      random_tests::setup(1'b1);
      random_all(1'b1);
      u_io.random_on = 1'b1;
      random_tests::traffic(cycles, 1'b1);
      u_io.random_on = 1'b0;
      random_all(1'b0);
      io_wait(20);
      u_io.report();
      random_tests::report();
    endtask

    // poisoned line beats answer SLVERR, others OKAY
    static task test_io_poison();
      logic [47:0] absent;
      logic [47:0] present;
      int serial;

      absent = error_tests::err_address(1, 13, 0);
      error_tests::err_poke_beat({absent[47:6], 6'd32}, 1'b1);
      yl2_ref_poison_beats(longint'(absent[47:6]), 'b10);
      serial = io_push_read(3, absent, 1, 5, IO_INCR);
      io_wait(20);
      if (u_io.response(serial, 0) != IO_OKAY || u_io.response(serial, 1) != IO_SLVERR)
        yl2_ref_fail(8, longint'(absent), $sformatf(
                     "read of a line poisoned in beat 1: rresp %0d and %0d, expected OKAY and SLVERR",
                     u_io.response(serial, 0), u_io.response(serial, 1)));
      io_expect_absent(absent, "poisoned read miss");

      // narrow beats inside and outside the poisoned half, then with the line in the L2
      for (int pass = 0; pass < 2; pass++) begin
        serial = io_push_read(4, absent + 48'd20, 7, 2, IO_INCR);
        io_wait(20);
        for (int beat = 0; beat < 8; beat++) begin
          logic [1:0] want;
          want = u_io.beat_address(serial, beat) >= {absent[47:6], 6'd32} ? IO_SLVERR : IO_OKAY;
          if (u_io.response(serial, beat) != want)
            yl2_ref_fail(8, longint'(u_io.beat_address(serial, beat)), $sformatf(
                         "narrow read beat %0d: rresp %0d, expected %0d", beat,
                         u_io.response(serial, beat), want));
        end
        push(2, CMD_LOAD, absent);
        push(2, CMD_EVICT, absent);
        wait_idle(20);
      end

      // poison on beat 0 of a line owned by a core
      present = error_tests::err_address(2, 14, 0);
      error_tests::err_poke_beat(present, 1'b1);
      yl2_ref_poison_beats(longint'(present[47:6]), 'b01);
      push(5, CMD_LOAD, present);
      wait_idle(20);
      serial = io_push_read(7, present, 1, 5, IO_WRAP);
      io_wait(20);
      if (u_io.response(serial, 0) != IO_SLVERR || u_io.response(serial, 1) != IO_OKAY)
        yl2_ref_fail(8, longint'(present), $sformatf(
                     "read of an owned line poisoned in beat 0: rresp %0d and %0d, expected SLVERR and OKAY",
                     u_io.response(serial, 0), u_io.response(serial, 1)));
    endtask

    // without the port every transaction is DECERR with zero data and has no effect
    static task test_io_off();
      logic [47:0] page;
      page = io_page();
      push(0, CMD_STORE, page);
      wait_idle(20);
      for (int burst = 0; burst < 3; burst++)
        for (int size = 0; size < 7; size += 2) begin
          void'(io_push_write(burst + size, page + 48'(64 * size), burst == 2 ? 3 : 9, size,
                                2'(burst), IO_STRB_FULL));
          void'(io_push_read(burst + size, page + 48'(64 * size), burst == 2 ? 3 : 9, size,
                               2'(burst)));
        end
      void'(io_push_write(3, page + 48'hFE0, 1, 5, IO_INCR, IO_STRB_FULL));
      io_wait(20);
      for (int line = 0; line < 16; line++) push(line % CORES, CMD_READ_UNCACHED, page + 48'(64 * line));
      wait_idle(20);
    endtask

    // I/O bursts cut by a reset, then traffic again
    static task test_io_reset_mid_burst();
      int wait_count;
      io_regions(8, 32, 1'b0);
      random_pool(64, 0);
      u_io.long_pct = 60;
      u_io.id_count = 4;
      u_io.issue_pct = 60;
      u_io.rready_pct = 60;
      u_io.w_pct = 50;
      random_all(1'b1);
      u_io.random_on = 1'b1;
      run_cycles(1000 + int'($urandom_range(3000)));

      // wait for a read part-way through its beats and a write part-way through its data
      wait_count = 0;
      while (wait_count < 4000) begin
        bit read_open;
        bit write_open;
        read_open = 1'b0;
        write_open = 1'b0;
        foreach (u_io.reads_open[i]) if (u_io.reads_open[i].beats > 0) read_open = 1'b1;
        if (u_io.w_order.size() > 0 && u_io.w_order[0].beats > 0) write_open = 1'b1;
        if (read_open && write_open) break;
        @(posedge clk);
        wait_count++;
      end
      $display("IO reset with %0d reads and %0d writes open, mid-burst found after %0d cycles",
               u_io.reads_open.size(), u_io.writes_open.size(), wait_count);
      if (yl2_ref_errors() != 0) finish(1'b0, "reference model before the reset");
      u_io.random_on = 1'b0;
      random_all(1'b0);
      reset_tests::reset_assert();
      run_cycles(3 + int'($urandom_range(10)));
      reset_tests::reset_models();
      for (int core = 0; core < CORES; core++)
        push(core, CMD_LOAD, address(core % BANKS, core * 5 % SETS, 950 + longint'(core), 0));
      reset_tests::reset_release();
      wait_idle(16);

      u_io.regions.delete();
      io_regions(8, 32, 1'b0);
      random_pool(64, 0);
      random_all(1'b1);
      u_io.random_on = 1'b1;
      run_cycles(15000);
      u_io.random_on = 1'b0;
      random_all(1'b0);
      io_wait(20);
      u_io.report();
    endtask

    static task test_io_reset_first_access();
      logic [47:0] addr;
      int read_serial;
      int write_serial;
      int line_serial;
      reset_tests::reset_assert();
      run_cycles(5);
      reset_tests::reset_models();
      addr = address(2, 17 % SETS, 777, 0);
      u_io.ar_pct = 100;
      u_io.aw_pct = 100;
      u_io.w_pct = 100;
      write_serial = io_push_write(1, addr, 1, 5, IO_INCR, IO_STRB_RANDOM);
      read_serial = io_push_read(2, addr + 48'h40, 1, 5, IO_INCR);
      for (int core = 0; core < CORES; core++)
        push(core, CMD_LOAD, address(core % BANKS, (core * 11 + 1) % SETS, 700 + longint'(core), core));
      io_first_arready = -1;
      io_first_awready = -1;
      io_track_first = 1'b1;
      reset_tests::reset_release();
      io_wait(20);
      io_track_first = 1'b0;

      $display("IO ready after the release: AR +%0d, AW +%0d, accepted AR +%0d, AW +%0d",
               io_first_arready - reset_release_cycle, io_first_awready - reset_release_cycle,
               u_io.accept_cycle(read_serial) - reset_release_cycle,
               u_io.accept_cycle(write_serial) - reset_release_cycle);
      if (io_first_arready < 0 || u_io.accept_cycle(read_serial) != io_first_arready)
        yl2_ref_fail(8, longint'(addr), "I/O read held from the release not accepted when arready rose");
      if (io_first_awready < 0 || u_io.accept_cycle(write_serial) != io_first_awready)
        yl2_ref_fail(8, longint'(addr), "I/O write held from the release not accepted when awready rose");
      if (io_first_arready >= 0 && io_first_arready - reset_release_cycle < longint'(SETS))
        yl2_ref_fail(8, longint'(addr), "arready before the initialization walk could have ended");

      // the write is visible, the read was served normally
      line_serial = io_push_read(3, addr, 1, 5, IO_INCR);
      io_wait(20);
      io_expect_line(line_serial, addr, io_merge(io_memory_line(addr), write_serial),
                     "line written by the first I/O write after the walk");
      io_expect_line(read_serial, addr + 48'h40, io_memory_line(addr + 48'h40),
                     "first I/O read after the walk");
    endtask

    static function longint io_last_done(input int serials[$]);
      longint last;
      last = 0;
      foreach (serials[i]) if (u_io.done_cycle(serials[i]) > last) last = u_io.done_cycle(serials[i]);
      return last;
    endfunction

    // long bursts that hit in the L2, read and write bandwidth
    static task test_io_bandwidth();
      localparam int PAGES = 4;
      logic [47:0] pages[PAGES];
      int serials[$];
      longint start;
      longint cycles;
      real read_rate;
      real write_rate;
      longint read_bytes;
      for (int page = 0; page < PAGES; page++) begin
        pages[page] = io_page();
        void'(io_push_write(page, pages[page], 127, 5, IO_INCR, IO_STRB_FULL));
      end
      io_wait(20);
      u_io.ar_pct = 100;
      u_io.aw_pct = 100;
      u_io.w_pct = 100;
      u_io.max_reads = 8;
      u_io.max_writes = 8;

      u_io.clear_stats();
      start = cycle_count;
      for (int burst = 0; burst < 32; burst++)
        serials.push_back(io_push_read(burst % 4, pages[burst % PAGES], 127, 5, IO_INCR));
      io_wait(1);
      cycles = io_last_done(serials) - start;
      read_rate = real'(u_io.r_bytes) / real'(cycles);
      read_bytes = u_io.r_bytes;

      u_io.clear_stats();
      serials.delete();
      start = cycle_count;
      for (int burst = 0; burst < 32; burst++)
        serials.push_back(io_push_write(burst % 4, pages[burst % PAGES], 127, 5, IO_INCR,
                                          IO_STRB_FULL));
      io_wait(1);
      cycles = io_last_done(serials) - start;
      write_rate = real'(u_io.w_bytes) / real'(cycles);
      $display("IO_BANDWIDTH read %.1f bytes per cycle, write %.1f bytes per cycle (32 bursts of 4 KiB hitting in the L2)",
               read_rate, write_rate);
      if (read_bytes != 32 * 4096 || u_io.w_bytes != 32 * 4096)
        yl2_ref_fail(8, 0, "bandwidth bursts did not move 128 KiB each way");
    endtask

  endclass

  // old names for the other test groups
  function automatic void io_regions(input int count, input int lines, input bit same_sets);
    io_tests::io_regions(count, lines, same_sets);
  endfunction

  task automatic io_wait(input int quiet);
    io_tests::io_wait(quiet);
  endtask

  `TB_TEST(io_read_states, io_tests::test_io_read_states())
  `TB_TEST(io_write_states, io_tests::test_io_write_states())
  `TB_TEST(io_bursts, io_tests::test_io_bursts())
  `TB_TEST(io_order, io_tests::test_io_order())
  `TB_TEST(io_illegal, io_tests::test_io_illegal())
  `TB_TEST(io_random, io_tests::test_io_random(12, 16, 1'b0, 64))
  `TB_TEST(io_random_small, io_tests::test_io_random(24, 16, 1'b1, 24))
  `TB_TEST(io_poison, io_tests::test_io_poison())
  `TB_TEST(io_off, io_tests::test_io_off())
  `TB_TEST(io_reset_mid_burst, io_tests::test_io_reset_mid_burst())
  `TB_TEST(io_reset_first_access, io_tests::test_io_reset_first_access())
  `TB_TEST(io_bandwidth, io_tests::test_io_bandwidth())
