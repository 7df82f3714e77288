  localparam int DATAPATH_RETIRE_BOUND = 24;
  localparam int DATAPATH_HIT_LATENCY = 14;
  localparam int DATAPATH_FILL_SETS = 8;
  localparam int DATAPATH_HOT_SET = 4;
  localparam int DATAPATH_HIT_READS = 160;
  localparam int DATAPATH_MISSES = 32;
  localparam int DATAPATH_HOT_LINES = 8;
  localparam int DATAPATH_STARVE_MISSES = 48;
  localparam int DATAPATH_STARVE_ROUNDS = 40;
  localparam real DATAPATH_MIN_LOOKUP_RATE = 0.5;

  // port monitors
  bit datapath_watch = 1'b0;
  longint datapath_rready_low;
  longint datapath_reads[BANKS];
  longint datapath_writes[BANKS];
  longint datapath_first_fill;
  longint datapath_last_fill;
  logic [41:0] datapath_read_line[BANKS][32];
  longint datapath_fill_cycle[logic [41:0]];
  longint datapath_grant_cycle[CORES][logic [41:0]];
  longint datapath_uncached_grants[$];
  longint datapath_hot_requests[$];
  bit datapath_gnt_beat[CORES];
  bit datapath_req_beat[CORES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int core = 0; core < CORES; core++) begin
        datapath_gnt_beat[core] = 1'b0;
        datapath_req_beat[core] = 1'b0;
      end
    end else if (datapath_watch) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (!m_axi_rready[bank]) datapath_rready_low++;
        if (m_axi_arvalid[bank] && m_axi_arready[bank]) begin
          datapath_reads[bank]++;
          datapath_read_line[bank][m_axi_arid[bank*5+:5]] = m_axi_araddr[bank*48+6+:42];
        end
        if (m_axi_awvalid[bank] && m_axi_awready[bank]) datapath_writes[bank]++;
        if (m_axi_rvalid[bank] && m_axi_rready[bank] && m_axi_rlast[bank]) begin
          datapath_fill_cycle[datapath_read_line[bank][m_axi_rid[bank*5+:5]]] = cycle_count;
          if (bank == 0) begin
            if (datapath_first_fill < 0) datapath_first_fill = cycle_count;
            datapath_last_fill = cycle_count;
          end
        end
      end
      for (int core = 0; core < CORES; core++) begin
        // first beat of every grant
        if (core_gnt_valid[core] && core_gnt_ready[core]) begin
          if (!datapath_gnt_beat[core]) begin
            datapath_grant_cycle[core][core_gnt_line[core*42+:42]] = cycle_count;
            if (core_gnt_opcode[core*4+:4] == OPC_READ_UNCACHED)
              datapath_uncached_grants.push_back(cycle_count);
          end
          datapath_gnt_beat[core] = core_gnt_has_data[core] && !core_gnt_last[core];
        end
        if (core_req_valid[core] && core_req_ready[core]) begin
          if (!datapath_req_beat[core] && core < 4 && core_req_addr[core*48+6+:2] == 2'd0)
            datapath_hot_requests.push_back(cycle_count);
          datapath_req_beat[core] = !core_req_last[core];
        end
      end
    end
  end

  class datapath_tests;

    static function void datapath_clear();
      datapath_rready_low = 0;
      for (int bank = 0; bank < BANKS; bank++) begin
        datapath_reads[bank]  = 0;
        datapath_writes[bank] = 0;
      end
      datapath_first_fill = -1;
      datapath_last_fill = -1;
      datapath_fill_cycle.delete();
      for (int core = 0; core < CORES; core++) datapath_grant_cycle[core].delete();
      datapath_uncached_grants.delete();
      datapath_hot_requests.delete();
    endfunction

    static function int datapath_count_between(ref longint cycles[$], input longint first,
                                               input longint last);
      int count;
      count = 0;
      foreach (cycles[index]) if (cycles[index] >= first && cycles[index] <= last) count++;
      return count;
    endfunction

    // prefetcher off, so that only the stimulus reads memory
    static task datapath_begin(input int read_latency);
      bit error;
      run_cycles(SETS + 16);
      u_apb.write(12'h030, 32'h0, error);
      if (error) yl2_ref_fail(-1, 0, "write of PREF_CTRL failed");
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, read_latency, 100, 1'b0, 1'b0);
      datapath_clear();
      datapath_watch = 1'b1;
    endtask

    // Sets 0, 8, 12 and up of bank 0 share data sub-bank 0 with the hot set 4. Every fill set is
    // full of dirty lines that no L1 holds, so each miss reads its victim from the sub-bank that
    // the ReadUncached hits keep busy, and its fill waits behind that read.
    static task test_fill_subbank_pressure();
      logic [47:0] hot[16];
      int fill_sets[DATAPATH_FILL_SETS];
      int overlap;
      longint tag;
      datapath_begin(10);
      tag = 80000;
      for (int index = 0; index < DATAPATH_FILL_SETS; index++)
        fill_sets[index] = index == 0 ? 0 : 4 * (index + 1);
      // keep these loops rolled, because Verilator would copy the inlined push
      // into one C++ function per iteration
      /*verilator unroll_disable*/
      for (int way = 0; way < 16; way++) begin
        hot[way] = {make_line(0, DATAPATH_HOT_SET, tag++, SET_BITS), 6'd0};
        push_write(way % CORES, hot[way], '1, 1'b1);
        /*verilator unroll_disable*/
        for (int index = 0; index < DATAPATH_FILL_SETS; index++)
          push_write((way + index) % CORES, {make_line(0, fill_sets[index], tag++, SET_BITS), 6'd0},
                     '1, 1'b1);
      end
      wait_idle(32);
      datapath_clear();

      /*verilator unroll_disable*/
      for (int core = 0; core < 4; core++)
        for (int index = 0; index < DATAPATH_HIT_READS; index++)
          push(core, CMD_READ_UNCACHED, {hot[(index + 4 * core) % 16][47:6], 3'(core), 3'd0});
      run_cycles(20);
      /*verilator unroll_disable*/
      for (int core = 4; core < CORES; core++)
        for (int index = 0; index < DATAPATH_MISSES; index++)
          push(core, index % 2 == 0 ? CMD_LOAD : CMD_STORE, {
               make_line(0, fill_sets[(index + core) % DATAPATH_FILL_SETS], tag++, SET_BITS),
               3'(index), 3'd0});
      wait_idle(32);

      overlap = datapath_count_between(datapath_uncached_grants, datapath_first_fill,
                                       datapath_last_fill);
      $display("DATAPATH fill pressure: %0d fills from cycle %0d to %0d, %0d writebacks, %0d hits in between",
               datapath_reads[0], datapath_first_fill, datapath_last_fill, datapath_writes[0],
               overlap);
      if (datapath_rready_low != 0)
        yl2_ref_fail(-1, 0, $sformatf("rready low in %0d bank cycles", datapath_rready_low));
      if (datapath_reads[0] != longint'(4 * DATAPATH_MISSES) ||
          datapath_writes[0] != longint'(4 * DATAPATH_MISSES))
        yl2_ref_fail(-1, 0, $sformatf("%0d reads and %0d writebacks in bank 0, expected %0d each",
                                      datapath_reads[0], datapath_writes[0], 4 * DATAPATH_MISSES));
      if (overlap < 100)
        yl2_ref_fail(-1, 0, $sformatf("only %0d hits while the fills arrived", overlap));
    endtask

    // Cores 0 to 3 load and evict their own lines, which cores 4 and 5 keep shared, so nearly every
    // lookup of bank 0 writes directory state. Core 6 misses with ReadShared, whose grant must
    // reach the port within the retirement bound of the last R beat. Core 7 misses with partial
    // WriteUncached, granted only after its entry retires and the write is looked up again, so its
    // grant is held to the retirement bound plus the hit latency bound.
    static task test_completion_starvation();
      logic [41:0] hot[4][DATAPATH_HOT_LINES];
      logic [41:0] reads[DATAPATH_STARVE_MISSES];
      logic [41:0] writes[DATAPATH_STARVE_MISSES];
      int worst_read;
      int worst_write;
      int late;
      real rate;
      longint tag;
      datapath_begin(60);
      tag = 90000;
      /*verilator unroll_disable*/
      for (int core = 0; core < 4; core++)
        for (int index = 0; index < DATAPATH_HOT_LINES; index++) begin
          hot[core][index] = make_line(0, 100 + DATAPATH_HOT_LINES * core + index, tag++, SET_BITS);
          push(4, CMD_LOAD, {hot[core][index], 6'd0});
        end
      wait_idle(20);
      /*verilator unroll_disable*/
      for (int core = 0; core < 4; core++)
        for (int index = 0; index < DATAPATH_HOT_LINES; index++)
          push(5, CMD_LOAD, {hot[core][index], 6'd0});
      wait_idle(20);
      datapath_clear();

      /*verilator unroll_disable*/
      for (int core = 0; core < 4; core++)
        for (int round = 0; round < DATAPATH_STARVE_ROUNDS; round++) begin
          /*verilator unroll_disable*/
          for (int index = 0; index < DATAPATH_HOT_LINES; index++)
            push(core, CMD_LOAD, {hot[core][index], 6'd0});
          /*verilator unroll_disable*/
          for (int index = 0; index < DATAPATH_HOT_LINES; index++)
            push(core, CMD_EVICT, {hot[core][index], 6'd0});
        end
      run_cycles(100);
      /*verilator unroll_disable*/
      for (int index = 0; index < DATAPATH_STARVE_MISSES; index++) begin
        reads[index] = make_line(0, 200 + index, tag++, SET_BITS);
        writes[index] = make_line(0, 300 + index, tag++, SET_BITS);
        push(6, CMD_LOAD, {reads[index], 6'd0});
        push_write(7, {writes[index], 6'd0}, 64'h0000_0000_0000_00FF, 1'b0);
      end
      wait_core(6);
      wait_core(7);
      rate = datapath_last_fill > datapath_first_fill ?
          real'(datapath_count_between(datapath_hot_requests, datapath_first_fill,
                                       datapath_last_fill)) /
          real'(datapath_last_fill - datapath_first_fill) : 0.0;
      wait_idle(32);

      worst_read = -1000;
      worst_write = -1000;
      late = 0;
      for (int index = 0; index < DATAPATH_STARVE_MISSES; index++) begin
        int latency;
        if (!datapath_fill_cycle.exists(reads[index]) ||
            !datapath_grant_cycle[6].exists(reads[index]) ||
            !datapath_fill_cycle.exists(writes[index]) ||
            !datapath_grant_cycle[7].exists(writes[index])) begin
          yl2_ref_fail(-1, longint'({reads[index], 6'd0}), "miss without a fill or a grant");
          continue;
        end
        latency = int'(datapath_grant_cycle[6][reads[index]] - datapath_fill_cycle[reads[index]]);
        if (latency > worst_read) worst_read = latency;
        if (latency > DATAPATH_RETIRE_BOUND) begin
          late++;
          if (late <= 4)
            yl2_ref_fail(6, longint'({reads[index], 6'd0}), $sformatf(
                         "ReadShared granted %0d cycles after its last R beat (cycle %0d)", latency,
                         datapath_fill_cycle[reads[index]]));
        end
        latency = int'(datapath_grant_cycle[7][writes[index]] - datapath_fill_cycle[writes[index]]);
        if (latency > worst_write) worst_write = latency;
        if (latency > DATAPATH_RETIRE_BOUND + DATAPATH_HIT_LATENCY) begin
          late++;
          if (late <= 4)
            yl2_ref_fail(7, longint'({writes[index], 6'd0}), $sformatf(
                         "WriteUncached granted %0d cycles after its last R beat (cycle %0d)",
                         latency, datapath_fill_cycle[writes[index]]));
        end
      end
      $display("DATAPATH completion starvation: %0.2f hot lookups per cycle, worst ReadShared %0d cycles, worst WriteUncached %0d cycles after the last R beat",
               rate, worst_read, worst_write);
      if (rate < DATAPATH_MIN_LOOKUP_RATE)
        yl2_ref_fail(-1, 0, $sformatf("hot stream reached %0.2f requests per cycle, below %0.2f", rate,
                                      DATAPATH_MIN_LOOKUP_RATE));
    endtask

  endclass

  `TB_TEST(fill_subbank_pressure, datapath_tests::test_fill_subbank_pressure())
  `TB_TEST(completion_starvation, datapath_tests::test_completion_starvation())
