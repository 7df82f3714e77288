  // watch of the ports from reset until every bank has walked its sets
  bit reset_watch = 1'b0;
  longint reset_release_cycle;
  longint reset_ready_cycle;
  int reset_quiet_errors;

  function automatic bit reset_walk_done();
    return u_top.gen_bank[0].u_bank.bk_init_done && u_top.gen_bank[1].u_bank.bk_init_done &&
        u_top.gen_bank[2].u_bank.bk_init_done && u_top.gen_bank[3].u_bank.bk_init_done;
  endfunction

  function automatic string reset_active_ports();
    string active;
    active = "";
    if (core_req_ready != '0) active = {active, $sformatf(" core_req_ready %b", core_req_ready)};
    if (core_srsp_ready != '0) active = {active, $sformatf(" core_srsp_ready %b", core_srsp_ready)};
    if (core_ack_ready != '0) active = {active, $sformatf(" core_ack_ready %b", core_ack_ready)};
    if (core_snp_valid != '0) active = {active, $sformatf(" core_snp_valid %b", core_snp_valid)};
    if (core_gnt_valid != '0) active = {active, $sformatf(" core_gnt_valid %b", core_gnt_valid)};
    if (m_axi_arvalid != '0) active = {active, $sformatf(" m_axi_arvalid %b", m_axi_arvalid)};
    if (m_axi_awvalid != '0) active = {active, $sformatf(" m_axi_awvalid %b", m_axi_awvalid)};
    if (m_axi_wvalid != '0) active = {active, $sformatf(" m_axi_wvalid %b", m_axi_wvalid)};
    if (m_axi_rready != '0) active = {active, $sformatf(" m_axi_rready %b", m_axi_rready)};
    if (m_axi_bready != '0) active = {active, $sformatf(" m_axi_bready %b", m_axi_bready)};
    if (s_axi_awready) active = {active, " s_axi_awready"};
    if (s_axi_wready) active = {active, " s_axi_wready"};
    if (s_axi_arready) active = {active, " s_axi_arready"};
    if (s_axi_bvalid) active = {active, " s_axi_bvalid"};
    if (s_axi_rvalid) active = {active, " s_axi_rvalid"};
    if (apb_pready) active = {active, " apb_pready"};
    if (irq) active = {active, " irq"};
    return active;
  endfunction

  always @(posedge clk) begin
    if (reset_watch) begin
      string active;
      active = reset_active_ports();
      if ((!rst_n || !reset_walk_done()) && active != "") begin
        reset_quiet_errors++;
        if (reset_quiet_errors <= 4)
          yl2_ref_fail(-1, 0, $sformatf("port active in reset or during the walk:%s", active));
      end
      if (rst_n && reset_ready_cycle < 0 && core_req_ready != '0) reset_ready_cycle = cycle_count;
    end
  end

  // first acceptance on every core while its request is held from the release
  longint reset_first_ready[CORES];
  longint reset_first_accept[CORES];
  bit reset_valid_dropped[CORES];
  bit reset_track_first = 1'b0;

  always @(posedge clk) begin
    if (reset_track_first && rst_n) begin
      for (int core = 0; core < CORES; core++) begin
        if (reset_first_accept[core] < 0 && !core_req_valid[core] &&
            cycle_count > reset_release_cycle + 4)
          reset_valid_dropped[core] = 1'b1;
        if (reset_first_ready[core] < 0 && core_req_ready[core])
          reset_first_ready[core] = cycle_count;
        if (reset_first_accept[core] < 0 && core_req_valid[core] && core_req_ready[core])
          reset_first_accept[core] = cycle_count;
      end
    end
  end

  class reset_tests;

    static function int reset_memory_outstanding();
      return gen_mem[0].u_mem.reads_outstanding + gen_mem[0].u_mem.writes_outstanding +
          gen_mem[1].u_mem.reads_outstanding + gen_mem[1].u_mem.writes_outstanding +
          gen_mem[2].u_mem.reads_outstanding + gen_mem[2].u_mem.writes_outstanding +
          gen_mem[3].u_mem.reads_outstanding + gen_mem[3].u_mem.writes_outstanding;
    endfunction

    // memory restarts from its initial contents together with the reference model
    static function void reset_models();
      gen_mem[0].u_mem.clear_contents();
      gen_mem[1].u_mem.clear_contents();
      gen_mem[2].u_mem.clear_contents();
      gen_mem[3].u_mem.clear_contents();
      default_knobs();
      yl2_ref_init(seed, AMO_EN);
    endfunction

    static task reset_assert();
      @(negedge clk);
      rst_n = 1'b0;
      reset_ready_cycle = -1;
      reset_quiet_errors = 0;
      reset_watch = 1'b1;
    endtask

    // release, then wait for the walk and check it took at least SETS cycles
    static task reset_release();
      @(negedge clk);
      rst_n = 1'b1;
      reset_release_cycle = cycle_count;
      for (int count = 0; count < 4 * SETS + 200 && reset_ready_cycle < 0; count++)
        @(posedge clk);
      if (reset_ready_cycle < 0) begin
        yl2_ref_fail(-1, 0, $sformatf("no core port ready %0d cycles after the release",
                                      4 * SETS + 200));
        return;
      end
      $display("RESET release at cycle %0d, first ready %0d cycles later (walk of %0d sets)",
               reset_release_cycle, reset_ready_cycle - reset_release_cycle, SETS);
      if (reset_ready_cycle - reset_release_cycle < longint'(SETS))
        yl2_ref_fail(-1, 0, $sformatf("ready %0d cycles after the release, before a walk of %0d sets",
                                      reset_ready_cycle - reset_release_cycle, SETS));
      if (reset_quiet_errors > 0)
        yl2_ref_fail(-1, 0, $sformatf("%0d cycles with a port active in reset or the walk",
                                      reset_quiet_errors));
      reset_watch = 1'b0;
    endtask

    static task reset_random_traffic(input int lines, input int cycles);
      random_pool(lines, 0);
      for (int core = 0; core < CORES; core++) begin
        issue_pct[core] = 80;
        snoop_ready_pct[core] = 70;
        grant_ready_pct[core] = 70;
        ack_delay_max[core] = 4;
        capacity[core] = 48;
      end
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 30 + 10 * bank, 80, 1'b1, 1'b0);
      random_all(1'b1);
      run_cycles(cycles);
    endtask

    // reset at a random cycle with every core busy and memory transactions open
    static task test_reset_mid_traffic();
      int cycles;
      int wait_count;
      int hold_cycles;
      int outstanding;
      reset_random_traffic(256, 1000 + int'($urandom_range(4000)));
      wait_count = 0;
      while ((core_busy != '1 || reset_memory_outstanding() < 4) && wait_count < 2000) begin
        @(posedge clk);
        wait_count++;
      end
      if (core_busy != '1 || reset_memory_outstanding() < 4)
        $display("RESET note: asserted with cores busy %b and %0d memory transactions open",
                 core_busy, reset_memory_outstanding());
      outstanding = reset_memory_outstanding();
      if (yl2_ref_errors() != 0) finish(1'b0, "reference model before the reset");

      reset_assert();
      $display("RESET asserted at cycle %0d, cores busy %b, %0d memory transactions open",
               cycle_count, core_busy, outstanding);
      hold_cycles = 3 + int'($urandom_range(20));
      run_cycles(hold_cycles);
      if (!memory_idle()) yl2_ref_fail(-1, 0, "memory model kept transactions over the reset");
      reset_models();

      // ready may wait for valid, so every core offers a load through the walk
      for (int core = 0; core < CORES; core++)
        push(core, CMD_LOAD, address(core % BANKS, core * 3 % SETS, 900 + longint'(core), 0));
      reset_release();

      if (!$value$plusargs("cycles=%d", cycles)) cycles = 10_000;
      reset_random_traffic(256, cycles);
    endtask

    // requests held valid from the release are accepted when ready rises
    static task test_reset_first_access();
      logic [47:0] lines[CORES];
      bit failed;
      reset_assert();
      run_cycles(5);
      reset_models();
      for (int core = 0; core < CORES; core++) begin
        lines[core] = address(core % BANKS, (core * 11 + 1) % SETS, 700 + longint'(core), core);
        reset_first_ready[core] = -1;
        reset_first_accept[core] = -1;
        reset_valid_dropped[core] = 1'b0;
        case (core % 4)
          0: push(core, CMD_LOAD, lines[core]);
          1: push(core, CMD_STORE, lines[core]);
          2: push(core, CMD_READ_UNCACHED, lines[core]);
          default: push_write(core, lines[core], 64'h00FF_0000_FFFF_00F0, 1'b1);
        endcase
      end
      reset_track_first = 1'b1;
      reset_release();
      wait_idle(32);
      reset_track_first = 1'b0;

      failed = 1'b0;
      for (int core = 0; core < CORES; core++) begin
        $display("RESET core %0d: ready at +%0d, accepted at +%0d", core,
                 reset_first_ready[core] - reset_release_cycle,
                 reset_first_accept[core] - reset_release_cycle);
        if (reset_valid_dropped[core])
          yl2_ref_fail(core, longint'(lines[core]), "request not held valid from the release");
        else if (reset_first_accept[core] < 0)
          yl2_ref_fail(core, longint'(lines[core]), "request held from the release never accepted");
        else if (reset_first_accept[core] != reset_first_ready[core])
          yl2_ref_fail(core, longint'(lines[core]), $sformatf(
                       "ready first rose at +%0d but the request was accepted at +%0d",
                       reset_first_ready[core] - reset_release_cycle,
                       reset_first_accept[core] - reset_release_cycle));
      end

      // the same lines once more, now that the block runs
      for (int core = 0; core < CORES; core++) push(core, CMD_READ_UNCACHED, lines[(core + 1) % CORES]);
      wait_idle(32);
    endtask

  endclass

  // old names for the other test groups
  task automatic reset_assert();
    reset_tests::reset_assert();
  endtask

  function automatic void reset_models();
    reset_tests::reset_models();
  endfunction

  task automatic reset_release();
    reset_tests::reset_release();
  endtask

  `TB_TEST(reset_mid_traffic, reset_tests::test_reset_mid_traffic())
  `TB_TEST(reset_first_access, reset_tests::test_reset_first_access())
