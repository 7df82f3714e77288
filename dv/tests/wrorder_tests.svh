  `include "yl2_defs.vh"

  longint wrorder_next_tag = 50000;

  // W order queue of bank 0
  int wrorder_w_peak = 0;
  int wrorder_w_full_cycles = 0;
  longint wrorder_w_first_full = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(u_top.gen_bank[0].u_bank.u_mem.u_w_order.count) > wrorder_w_peak)
        wrorder_w_peak <= int'(u_top.gen_bank[0].u_bank.u_mem.u_w_order.count);
      if (!u_top.gen_bank[0].u_bank.u_mem.u_w_order.in_ready) begin
        wrorder_w_full_cycles <= wrorder_w_full_cycles + 1;
        if (wrorder_w_first_full < 0) wrorder_w_first_full <= cycle_count;
      end
    end
  end

  // grant data buffers of every core port: beats held and cycles without a free place
  int wrorder_gntd_peak[CORES][BANKS];
  int wrorder_gntd_full_cycles[CORES][BANKS];

  for (genvar core = 0; core < CORES; core++) begin : wrorder_gen_core
    for (genvar bank = 0; bank < BANKS; bank++) begin : wrorder_gen_bank
      always @(posedge clk) begin
        if (rst_n) begin
          int held;
          held = int'(u_top.gen_cport[core].u_cport.gen_bank[bank].u_gntd_buf.count);
          if (held > wrorder_gntd_peak[core][bank]) wrorder_gntd_peak[core][bank] = held;
          if (!u_top.gen_cport[core].u_cport.gen_bank[bank].u_gntd_buf.in_ready)
            wrorder_gntd_full_cycles[core][bank]++;
        end
      end
    end
  end

  class wrorder_tests;

    static function logic [47:0] line_address(input int bank, input int set, input int word);
      wrorder_next_tag++;
      return address(bank, set % SETS, wrorder_next_tag, word);
    endfunction

    static function void fail(input logic [47:0] addr, input string text);
      yl2_ref_fail(-1, longint'(addr), text);
    endfunction

    static function void write_latency(input int bank, input int latency);
      case (bank)
        0: gen_mem[0].u_mem.write_latency = latency;
        1: gen_mem[1].u_mem.write_latency = latency;
        2: gen_mem[2].u_mem.write_latency = latency;
        default: gen_mem[3].u_mem.write_latency = latency;
      endcase
    endfunction

    static function int present(input logic [47:0] lines[$]);
      int count;
      count = 0;
      foreach (lines[index]) begin
        int way;
        logic [DIR_BITS-1:0] dir;
        if (dir_lookup(lines[index][47:6], way, dir)) count++;
      end
      return count;
    endfunction

    // Flush-all fills the writeback buffer of bank 0 with dirty lines while its memory is
    // closed, and every core then reads those lines again and again. The memory opens once the
    // first read is granted, and B responses come one cycle after the data. The forwards then
    // hold the buffer's read port in two cycles of every three, so W beats leave the order queue
    // more slowly than freed slots let new AWs join it, and the queue fills.
    static task test_write_order_flush();
      logic [47:0] dirty[$];
      bit flushed[logic [41:0]];
      longint start;
      longint done;
      longint limit;
      longint read_start;
      int reads;
      int granted;
      int forwarded;
      int bank;
      bank = 0;
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      for (int index = 0; index < YL2_WB_ENTRIES; index++) begin
        dirty.push_back(line_address(bank, 16 + index, index % 8));
        flushed[dirty[index][47:6]] = 1'b1;
        push(index % 4, CMD_STORE, dirty[index]);
        push(index % 4, CMD_EVICT, dirty[index]);
      end
      wait_idle(20);
      foreach (dirty[index]) check_dir(dirty[index], 8'h00, NONE, 1, "dirty line before the flush");

      memory_knobs(bank, 20, 0, 1'b0, 1'b0);
      csr_tests::csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_FLUSH_DONE);
      csr_tests::csr_flush_start(start);

      // The walk may need every set's bound, and a repeated lookup on every way of a dirty
      // line is allowed for as well. It never waits for a writeback entry, because the buffer
      // has one for every dirty line.
      limit = longint'(SETS) * 68 + longint'(dirty.size()) * 16 * 8;
      while (present(dirty) > 0 && cycle_count - start < limit) run_cycles(8);
      if (present(dirty) > 0) begin
        fail(dirty[0], $sformatf("%0d of %0d dirty lines still present %0d cycles into the flush",
                                 present(dirty), dirty.size(), cycle_count - start));
        return;
      end
      $display("WRORDER %0d dirty lines of bank %0d in the writeback buffer %0d cycles into the flush",
               dirty.size(), bank, cycle_count - start);

      @(negedge clk);
      read_start = cycle_count;
      reads = 0;
      for (int core = 0; core < CORES; core++) max_outstanding[core] = 16;
      for (int round = 0; round < 16; round++)
        for (int core = 0; core < CORES; core++) begin
          push(core, CMD_READ_UNCACHED, dirty[(core + CORES * round + round / 4) % dirty.size()]);
          reads++;
        end
      for (int count = 0; count < 2000 && (core_gnt_valid & core_gnt_ready) == '0; count++)
        @(posedge clk);
      if ((core_gnt_valid & core_gnt_ready) == '0)
        fail(dirty[0], "no read of a buffered line granted while the memory was closed");

      write_latency(bank, 1);
      memory_knobs(bank, 20, 100, 1'b0, 1'b0);
      csr_tests::csr_flush_wait(start, 400_000, done);
      csr_tests::csr_write("IRQ_ENABLE", 32'h0);
      wait_idle(20);
      write_latency(bank, 20);

      // a read granted before the B of its line was served from the buffer
      granted = 0;
      forwarded = 0;
      foreach (err_grants[index]) begin
        logic [41:0] line;
        line = err_grants[index].line;
        if (err_grants[index].cycle < read_start || err_grants[index].opcode != OPC_READ_UNCACHED ||
            !flushed.exists(line))
          continue;
        granted++;
        if (!wb_b_cycle.exists(line) || wb_b_cycle[line] > err_grants[index].cycle) forwarded++;
      end
      $display("WRORDER %0d of %0d reads forwarded, W order queue peak %0d places, full in %0d cycles from cycle %0d, flush done after %0d cycles",
               forwarded, granted, wrorder_w_peak, wrorder_w_full_cycles, wrorder_w_first_full,
               done - start);
      if (granted != reads)
        fail(dirty[0], $sformatf("%0d reads of flushed lines granted, %0d issued", granted, reads));
      if (forwarded == 0) fail(dirty[0], "no read served from the writeback buffer");
      if (wrorder_w_full_cycles == 0)
        fail(dirty[0], $sformatf("W order queue of bank %0d never full, peak %0d places", bank,
                                 wrorder_w_peak));
      foreach (dirty[index]) csr_tests::csr_expect_memory_latest(dirty[index], "flushed line");
      csr_tests::csr_write("PREF_CTRL", 32'h1821);
    endtask

    // Core 0 holds its grant channel while bank 1 has more of its loads to grant than core 0's
    // buffer for that bank takes, so the bank stops at its credits with the buffer full.
    static task test_grant_buffer_depth();
      logic [47:0] lines[$];
      int core;
      int bank;
      int beats;
      core = 0;
      bank = 1;
      beats = 2 * YL2_GNTD_SLOTS;
      max_outstanding[core] = YL2_GNTD_SLOTS + 2;
      grant_ready_pct[core] = 0;
      for (int index = 0; index < YL2_GNTD_SLOTS + 2; index++) begin
        lines.push_back(line_address(bank, 200 + index, index % 8));
        push(core, CMD_LOAD, lines[index]);
      end
      for (int count = 0; count < 2000 && wrorder_gntd_full_cycles[core][bank] == 0; count++)
        @(posedge clk);
      run_cycles(200);
      $display("WRORDER grant data buffer of bank %0d at core %0d: peak %0d beats, full in %0d cycles",
               bank, core, wrorder_gntd_peak[core][bank], wrorder_gntd_full_cycles[core][bank]);
      if (int'(u_top.gen_cport[0].u_cport.gen_bank[1].u_gntd_buf.count) != beats)
        fail(lines[0], $sformatf("grant data buffer holds %0d beats after 200 cycles, expected %0d",
                                 int'(u_top.gen_cport[0].u_cport.gen_bank[1].u_gntd_buf.count),
                                 beats));
      if (wrorder_gntd_peak[core][bank] > beats)
        fail(lines[0], $sformatf("grant data buffer held %0d beats, more than %0d lines",
                                 wrorder_gntd_peak[core][bank], YL2_GNTD_SLOTS));
      if (wrorder_gntd_full_cycles[core][bank] == 0)
        fail(lines[0], "grant data buffer never full");

      grant_ready_pct[core] = 100;
      wait_idle(20);
      foreach (lines[index])
        if (yl2_ref_l1_state(core, longint'(lines[index][47:6])) == ST_I)
          yl2_ref_fail(core, longint'(lines[index]), "load not served after the grants waited");
    endtask

  endclass

  `TB_TEST(cover_write_order_flush, wrorder_tests::test_write_order_flush())
  `TB_TEST(cover_grant_buffer_depth, wrorder_tests::test_grant_buffer_depth())
