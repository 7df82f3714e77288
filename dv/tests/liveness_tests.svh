  // A clean gets each of its lookups within the 16-cycle maintenance share, and its snoop, the
  // data brought back and the array write are taken as one request hit with snoops at the largest
  // such figure (Atomic, 30 + S). The writeback is counted from its AW valid to its B at the
  // memory port.
  localparam int LIVENESS_MNT_SHARE = 16;
  localparam int LIVENESS_MNT_LOOKUPS = 2;
  localparam int LIVENESS_SNOOP_FIXED = 30;
  localparam int LIVENESS_CLEAN_WATCH = 2000;
  localparam int LIVENESS_SETTLE = 100;
  localparam int LIVENESS_CLEAN_SET = 12;

  // The clean of a line with an L1 owner meets an uncorrectable state word in another way of
  // its set. Handling the word needs the maintenance entry that the clean holds, so the bound
  // takes a third maintenance lookup and a second snoop (SnoopInvalidate of the lost line).
  localparam int LIVENESS_LOST_SET = 14;
  localparam int LIVENESS_LOST_HOLD = 24;
  localparam int LIVENESS_LOST_OFFER = 400;
  localparam int LIVENESS_LOST_LOOKUPS = 3;
  localparam int LIVENESS_LOST_SNOOPS = 2;
  localparam int LIVENESS_LOST_LINES = 6;

  // With one way a set holds one of the lines at a time, so every request may need a miss of its
  // own after the miss before it has retired: the Atomic miss figure (25 + A + R) and the 34-cycle
  // retirement bound, for each request of a case.
  localparam int LIVENESS_MISS_FIXED = 25;
  localparam int LIVENESS_RETIRE = 34;
  localparam int LIVENESS_REQUESTS = 16;
  localparam int LIVENESS_WATCH = 3000;

  longint liveness_next_tag = 97000;

  // the line of the clean tests, its snoops, Upgrades and writeback
  bit liveness_clean_on = 1'b0;
  logic [41:0] liveness_line;
  int liveness_downgrades;
  int liveness_invalidates;
  longint liveness_offer[$];
  longint liveness_answer[$];
  logic [511:0] liveness_answer_data[$];
  bit liveness_answer_dirty[$];
  bit liveness_offered;
  longint liveness_offer_cycle;
  bit liveness_srsp_beat;
  logic [255:0] liveness_srsp_data0;
  longint liveness_upgrade_accept[$];
  longint liveness_upgrade_grant[$];
  logic [1:0] liveness_upgrade_state[$];
  bit liveness_upgrade_data[$];
  longint liveness_aw_valid[$];
  longint liveness_b[$];
  bit liveness_aw_shown;
  longint liveness_aw_shown_cycle;
  bit liveness_b_due;
  logic [4:0] liveness_b_id;

  always @(posedge clk) begin
    if (rst_n && liveness_clean_on) begin
      int bank;
      bank = int'(liveness_line[1:0]);

      if (core_snp_valid[0] && core_snp_line[0+:42] == liveness_line) begin
        if (!liveness_offered) begin
          liveness_offered = 1'b1;
          liveness_offer_cycle = cycle_count;
        end
        if (core_snp_ready[0]) begin
          liveness_offered = 1'b0;
          if (core_snp_opcode[0]) begin
            liveness_downgrades++;
            liveness_offer.push_back(liveness_offer_cycle);
          end else begin
            liveness_invalidates++;
          end
        end
      end

      if (core_srsp_valid[0] && core_srsp_ready[0] && core_srsp_line[0+:42] == liveness_line) begin
        if (core_srsp_has_data[0] && !core_srsp_last[0]) begin
          liveness_srsp_beat = 1'b1;
          liveness_srsp_data0 = core_srsp_data[0+:256];
        end else begin
          liveness_answer.push_back(cycle_count);
          liveness_answer_dirty.push_back(core_srsp_has_data[0]);
          liveness_answer_data.push_back(core_srsp_has_data[0] ?
                                         {core_srsp_data[0+:256], liveness_srsp_data0} : '0);
          liveness_srsp_beat = 1'b0;
        end
      end

      if (core_req_valid[0] && core_req_ready[0] && core_req_opcode[0+:4] == OPC_UPGRADE &&
          core_req_addr[6+:42] == liveness_line)
        liveness_upgrade_accept.push_back(cycle_count);
      if (core_gnt_valid[0] && core_gnt_ready[0] && core_gnt_last[0] &&
          core_gnt_opcode[0+:4] == OPC_UPGRADE && core_gnt_line[0+:42] == liveness_line) begin
        liveness_upgrade_grant.push_back(cycle_count);
        liveness_upgrade_state.push_back(core_gnt_state[0+:2]);
        liveness_upgrade_data.push_back(core_gnt_has_data[0]);
      end

      if (m_axi_awvalid[bank] && m_axi_awaddr[bank*48+6+:42] == liveness_line) begin
        if (!liveness_aw_shown) begin
          liveness_aw_shown = 1'b1;
          liveness_aw_shown_cycle = cycle_count;
        end
        if (m_axi_awready[bank]) begin
          liveness_aw_shown = 1'b0;
          liveness_aw_valid.push_back(liveness_aw_shown_cycle);
          liveness_b_due = 1'b1;
          liveness_b_id = m_axi_awid[bank*5+:5];
        end
      end
      if (liveness_b_due && m_axi_bvalid[bank] && m_axi_bready[bank] &&
          m_axi_bid[bank*5+:5] == liveness_b_id) begin
        liveness_b_due = 1'b0;
        liveness_b.push_back(cycle_count);
      end
    end
  end

  // snoops and writebacks of the line whose state word is lost
  bit liveness_lost_on = 1'b0;
  logic [41:0] liveness_lost_line;
  int liveness_lost_snoops;
  bit liveness_lost_offered;
  longint liveness_lost_offer;
  longint liveness_lost_answer;
  bit liveness_lost_aw_shown;
  longint liveness_lost_aw;
  longint liveness_lost_b;
  int liveness_lost_writes;
  bit liveness_lost_b_due;
  logic [4:0] liveness_lost_b_id;

  always @(posedge clk) begin
    if (rst_n && liveness_lost_on) begin
      int bank;
      bank = int'(liveness_lost_line[1:0]);

      for (int core = 0; core < CORES; core++)
        if (core_snp_valid[core] && core_snp_ready[core] &&
            core_snp_line[core*42+:42] == liveness_lost_line)
          liveness_lost_snoops++;
      if (core_snp_valid[1] && core_snp_line[42+:42] == liveness_lost_line &&
          !liveness_lost_offered) begin
        liveness_lost_offered = 1'b1;
        liveness_lost_offer = cycle_count;
      end
      if (liveness_lost_offered && liveness_lost_answer < 0 && core_srsp_valid[1] &&
          core_srsp_ready[1] && core_srsp_last[1] && core_srsp_line[42+:42] == liveness_lost_line)
        liveness_lost_answer = cycle_count;

      if (m_axi_awvalid[bank] && m_axi_awaddr[bank*48+6+:42] == liveness_lost_line) begin
        if (!liveness_lost_aw_shown) begin
          liveness_lost_aw_shown = 1'b1;
          if (liveness_lost_aw < 0) liveness_lost_aw = cycle_count;
        end
        if (m_axi_awready[bank]) begin
          liveness_lost_aw_shown = 1'b0;
          liveness_lost_writes++;
          liveness_lost_b_due = 1'b1;
          liveness_lost_b_id = m_axi_awid[bank*5+:5];
        end
      end
      if (liveness_lost_b_due && m_axi_bvalid[bank] && m_axi_bready[bank] &&
          m_axi_bid[bank*5+:5] == liveness_lost_b_id) begin
        liveness_lost_b_due = 1'b0;
        if (liveness_lost_b < 0) liveness_lost_b = cycle_count;
      end
    end
  end

  // Core 0 sends an Upgrade whenever it holds the line in S. The L1 model stores at the grant of
  // E and on every store command while it holds E, so the line is taken back to M each time.
  bit liveness_drive_on = 1'b0;
  int liveness_drive_word = 0;

  always @(negedge clk) begin
    if (rst_n && liveness_drive_on && cmd_queue[0].size() == 0 &&
        !gen_l1[0].u_l1.line_requested(liveness_line)) begin
      int state;
      state = yl2_ref_l1_state(0, longint'(liveness_line));
      if (state == ST_S || state == ST_E) begin
        liveness_drive_word = (liveness_drive_word + 1) % 8;
        push(0, CMD_STORE, {liveness_line, 3'(liveness_drive_word), 3'd0});
      end
    end
  end

  // WriteUncached and Atomic requests to one set, from acceptance to grant, and the memory read
  // times of that bank
  typedef struct {
    int core;
    logic [41:0] line;
    logic [3:0] opcode;
    longint accept;
    longint grant;
  } liveness_request_t;

  bit liveness_log_on = 1'b0;
  int liveness_log_bank;
  int liveness_log_set;
  liveness_request_t liveness_requests[$];
  bit liveness_req_beat[CORES];
  bit liveness_ar_shown;
  longint liveness_ar_shown_cycle;
  longint liveness_ar_cycle[32];
  int liveness_a_max;
  int liveness_r_max;
  int liveness_reads;

  function automatic bit liveness_in_set(input logic [41:0] line);
    return int'(line[1:0]) == liveness_log_bank &&
        int'((line >> 2) & 42'(SETS - 1)) == liveness_log_set;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int core = 0; core < CORES; core++) liveness_req_beat[core] = 1'b0;
    end else if (liveness_log_on) begin
      int bank;
      bank = liveness_log_bank;
      for (int core = 0; core < CORES; core++) begin
        logic [3:0] opcode;
        logic [41:0] line;
        opcode = core_req_opcode[core*4+:4];
        line = core_req_addr[core*48+6+:42];
        if (core_req_valid[core] && core_req_ready[core]) begin
          if (!liveness_req_beat[core] && liveness_in_set(line) &&
              (opcode == OPC_WRITE_UNCACHED || opcode == OPC_ATOMIC)) begin
            liveness_request_t request;
            request.core = core;
            request.line = line;
            request.opcode = opcode;
            request.accept = cycle_count;
            request.grant = -1;
            liveness_requests.push_back(request);
          end
          liveness_req_beat[core] = !core_req_last[core];
        end
        if (core_gnt_valid[core] && core_gnt_ready[core] && core_gnt_last[core])
          foreach (liveness_requests[index])
            if (liveness_requests[index].core == core && liveness_requests[index].grant < 0 &&
                liveness_requests[index].line == core_gnt_line[core*42+:42] &&
                liveness_requests[index].opcode == core_gnt_opcode[core*4+:4]) begin
              liveness_requests[index].grant = cycle_count;
              break;
            end
      end

      if (m_axi_arvalid[bank]) begin
        if (!liveness_ar_shown) begin
          liveness_ar_shown = 1'b1;
          liveness_ar_shown_cycle = cycle_count;
        end
        if (m_axi_arready[bank]) begin
          liveness_ar_shown = 1'b0;
          if (int'(cycle_count - liveness_ar_shown_cycle) > liveness_a_max)
            liveness_a_max = int'(cycle_count - liveness_ar_shown_cycle);
          liveness_ar_cycle[int'(m_axi_arid[bank*5+:5])] = cycle_count;
        end
      end
      if (m_axi_rvalid[bank] && m_axi_rready[bank] && m_axi_rlast[bank]) begin
        int time_r;
        time_r = int'(cycle_count - liveness_ar_cycle[int'(m_axi_rid[bank*5+:5])]);
        if (time_r > liveness_r_max) liveness_r_max = time_r;
        liveness_reads++;
      end
    end
  end

  // Held entries under load. Memory reads take 20 cycles. In the clean case every B of the
  // bank comes 200 cycles after its write, so the 16 write slots and the 32 writeback entries
  // behind them stay busy while stores of fresh lines keep the sets full of dirty lines.
  localparam int LIVENESS_STREAM_READ = 20;
  localparam int LIVENESS_STREAM_B = 200;
  localparam int LIVENESS_STREAM_CAPACITY = 4;
  localparam int LIVENESS_WRITE_SLOTS = 16;
  localparam int LIVENESS_WARM_WRITES = 64;
  localparam int LIVENESS_WARM_LIMIT = 30000;
  localparam int LIVENESS_STREAM_LIMIT = 12000;
  localparam int LIVENESS_DRAIN = 40000;

  // The liveness proof assumes that a held entry is released within 128 cycles of becoming held.
  localparam int LIVENESS_RELEASE = 128;
  localparam int LIVENESS_LOAD_SET = 9;
  localparam int LIVENESS_LOAD_ROUNDS = 2;
  localparam int LIVENESS_LOAD_WATCH = 20000;
  localparam int LIVENESS_HOT_LINES = 16;
  localparam int LIVENESS_HOT_PCT = 50;
  localparam int LIVENESS_GRANT_READY = 30;

  // stores of fresh lines from the streaming cores, or loads of the hot lines
  bit liveness_stream_on = 1'b0;
  int liveness_stream_bank;
  int liveness_stream_first;
  int liveness_stream_hot_pct;
  longint liveness_stream_pushed;
  logic [41:0] liveness_hot[$];

  always @(negedge clk) begin
    if (rst_n && liveness_stream_on)
      for (int core = liveness_stream_first; core < CORES; core++)
        if (cmd_queue[core].size() < 2) begin
          int draw;
          int pick;
          logic [41:0] line;
          draw = int'($urandom_range(99));
          if (liveness_hot.size() > 0 && draw < liveness_stream_hot_pct) begin
            pick = int'($urandom_range(liveness_hot.size() - 1));
            line = liveness_hot[pick];
            push(core, CMD_LOAD, {line, 3'(core), 3'd0});
          end else begin
            liveness_next_tag++;
            pick = int'($urandom_range(SETS - 1));
            line = make_line(liveness_stream_bank, pick, liveness_next_tag, SET_BITS);
            push(core, CMD_STORE, {line, 3'(core), 3'd0});
          end
          liveness_stream_pushed++;
        end
  end

  // writes of one bank from AW valid to B, and the most outstanding at once
  bit liveness_wb_on = 1'b0;
  int liveness_wb_bank;
  int liveness_wb_max;
  int liveness_wb_issued;
  int liveness_wb_answered;
  int liveness_wb_open;
  int liveness_wb_peak;
  bit liveness_wb_shown;
  longint liveness_wb_shown_cycle;
  longint liveness_wb_start[LIVENESS_WRITE_SLOTS];
  bit liveness_wb_started[LIVENESS_WRITE_SLOTS];

  always @(posedge clk) begin
    if (rst_n && liveness_wb_on) begin
      int bank;
      bank = liveness_wb_bank;
      if (m_axi_awvalid[bank]) begin
        if (!liveness_wb_shown) begin
          liveness_wb_shown = 1'b1;
          liveness_wb_shown_cycle = cycle_count;
        end
        if (m_axi_awready[bank]) begin
          int id;
          id = int'(m_axi_awid[bank*5+:4]);
          liveness_wb_shown = 1'b0;
          liveness_wb_start[id] = liveness_wb_shown_cycle;
          liveness_wb_started[id] = 1'b1;
          liveness_wb_issued++;
        end
      end
      if (m_axi_bvalid[bank] && m_axi_bready[bank]) begin
        int id;
        id = int'(m_axi_bid[bank*5+:4]);
        if (liveness_wb_started[id]) begin
          if (int'(cycle_count - liveness_wb_start[id]) > liveness_wb_max)
            liveness_wb_max = int'(cycle_count - liveness_wb_start[id]);
          liveness_wb_started[id] = 1'b0;
          liveness_wb_answered++;
        end
      end
      liveness_wb_open = 0;
      foreach (liveness_wb_started[id]) if (liveness_wb_started[id]) liveness_wb_open++;
      if (liveness_wb_open > liveness_wb_peak) liveness_wb_peak = liveness_wb_open;
    end
  end

  class liveness_tests;

    static function void fail(input logic [47:0] addr, input string text);
      yl2_ref_fail(-1, longint'(addr), text);
    endfunction

    static function logic [41:0] fresh_line(input int bank, input int set);
      liveness_next_tag++;
      return make_line(bank, set % SETS, liveness_next_tag, SET_BITS);
    endfunction

    static function string cycles_of(input longint list[$]);
      string text;
      text = "";
      foreach (list[index]) begin
        if (index == 6) begin
          text = {text, " ..."};
          break;
        end
        text = {text, index == 0 ? "" : " ", $sformatf("%0d", list[index])};
      end
      return text;
    endfunction

    static function void clean_watch_start(input logic [41:0] line);
      liveness_line = line;
      liveness_downgrades = 0;
      liveness_invalidates = 0;
      liveness_offer.delete();
      liveness_answer.delete();
      liveness_answer_data.delete();
      liveness_answer_dirty.delete();
      liveness_offered = 1'b0;
      liveness_srsp_beat = 1'b0;
      liveness_upgrade_accept.delete();
      liveness_upgrade_grant.delete();
      liveness_upgrade_state.delete();
      liveness_upgrade_data.delete();
      liveness_aw_valid.delete();
      liveness_b.delete();
      liveness_aw_shown = 1'b0;
      liveness_b_due = 1'b0;
      liveness_clean_on = 1'b1;
    endfunction

    // A MNT_CMD or FLUSH_CMD write after the clean must be taken, and its operation must end.
    static task later_command(input string name, input logic [31:0] value, input int done_bit,
                              inout string problems[$]);
      logic [31:0] unused;
      logic [31:0] status;
      bit error;
      longint start;
      csr_tests::csr_clear_status(32'h1 << done_bit);
      csr_tests::csr_access(1'b1, csr_tests::csr_off(name), value, 4'hF, unused, error);
      start = cycle_count;
      if (error) begin
        csr_tests::csr_read("STATUS", status);
        problems.push_back($sformatf("%s write ending at cycle %0d completed with pslverr (STATUS %h), expected it taken",
                                     name, start, status));
        return;
      end
      while (cycle_count < start + 100_000) begin
        csr_tests::csr_read("IRQ_STATUS", status);
        if (status[done_bit]) return;
        run_cycles(8);
      end
      problems.push_back($sformatf("operation of the %s write at cycle %0d not done in 100000 cycles",
                                   name, start));
    endtask

    // Core 0 holds line X in M, a clean of X starts, and core 0 sends an Upgrade whenever the
    // clean's SnoopDowngrade leaves it in S.
    static task clean_upgrade(input bit by_setway);
      logic [41:0] line;
      logic [47:0] addr;
      logic [47:0] absent;
      int way;
      logic [DIR_BITS-1:0] dir;
      logic [31:0] unused;
      logic [31:0] status;
      logic [31:0] irq_status;
      logic [511:0] memory;
      logic [1:0] poison;
      bit error;
      longint start;
      longint done;
      longint window_end;
      longint snoop_time;
      longint write_time;
      longint bound;
      int fixed;
      int writes;
      string what;
      string problems[$];
      string later[$];

      what = by_setway ? "clean by set and way" : "clean by address";
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      line = fresh_line(0, LIVENESS_CLEAN_SET);
      addr = {line, 6'd0};
      push(0, CMD_STORE, addr);
      wait_idle(32);
      if (yl2_ref_l1_state(0, longint'(line)) != ST_M || !dir_lookup(line, way, dir)) begin
        fail(addr, $sformatf("%s set-up: line not held by core 0 in M and present in the L2", what));
        return;
      end

      csr_tests::csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_MNT_DONE);
      if (by_setway) csr_tests::csr_write("MNT_SETWAY", 32'(line[1:0]) | (32'(LIVENESS_CLEAN_SET) << 4) |
                                          (32'(way) << 16));
      else begin
        csr_tests::csr_write("MNT_ADDR_LO", {addr[31:6], 6'd0});
        csr_tests::csr_write("MNT_ADDR_HI", {16'd0, addr[47:32]});
      end
      clean_watch_start(line);
      liveness_drive_on = 1'b1;
      csr_tests::csr_access(1'b1, csr_tests::csr_off("MNT_CMD"),
                            32'(CSR_MNT_CLEAN) | (by_setway ? 32'h10 : 32'h0), 4'hF, unused, error);
      start = cycle_count;
      if (error) problems.push_back("MNT_CMD refused while idle");

      // the clean and the Upgrade, watched until both are over
      done = -1;
      while (cycle_count < start + longint'(LIVENESS_CLEAN_WATCH)) begin
        @(negedge clk);
        if (done < 0 && irq) done = cycle_count;
        if (done >= 0 && liveness_upgrade_grant.size() > 0 &&
            cycle_count >= done + longint'(LIVENESS_SETTLE) &&
            cycle_count >= liveness_upgrade_grant[0] + longint'(LIVENESS_SETTLE))
          break;
      end
      liveness_clean_on = 1'b0;
      window_end = cycle_count;
      writes = liveness_aw_valid.size();
      memory_line(line, memory, poison);
      csr_tests::csr_read("STATUS", status);
      csr_tests::csr_read("IRQ_STATUS", irq_status);

      // later commands while core 0 goes on
      absent = {fresh_line(1, LIVENESS_CLEAN_SET), 6'd0};
      csr_tests::csr_write("IRQ_ENABLE", (32'h1 << CSR_IRQ_MNT_DONE) | (32'h1 << CSR_IRQ_FLUSH_DONE));
      csr_tests::csr_write("MNT_ADDR_LO", {absent[31:6], 6'd0});
      csr_tests::csr_write("MNT_ADDR_HI", {16'd0, absent[47:32]});
      later_command("MNT_CMD", 32'(CSR_MNT_CLEAN), CSR_IRQ_MNT_DONE, later);
      later_command("FLUSH_CMD", 32'h1, CSR_IRQ_FLUSH_DONE, later);
      liveness_drive_on = 1'b0;
      csr_tests::csr_clear_status((32'h1 << CSR_IRQ_MNT_DONE) | (32'h1 << CSR_IRQ_FLUSH_DONE));
      csr_tests::csr_write("IRQ_ENABLE", 32'h0);

      // one snoop, one writeback of the snooped data
      if (liveness_downgrades != 1)
        problems.push_back($sformatf("%0d SnoopDowngrades to core 0 from cycle %0d to %0d (offered at %s), expected exactly one",
                                     liveness_downgrades, start, window_end, cycles_of(liveness_offer)));
      if (liveness_invalidates != 0)
        problems.push_back($sformatf("%0d SnoopInvalidates to core 0, expected none", liveness_invalidates));
      if (liveness_answer.size() == 0 || !liveness_answer_dirty[0])
        problems.push_back("no snoop response with the dirty data of core 0");
      if (writes != 1)
        problems.push_back($sformatf("%0d memory writes of the line from cycle %0d to %0d, expected one",
                                     writes, start, window_end));
      if (liveness_answer.size() > 0 && liveness_answer_dirty[0] && writes > 0 &&
          (memory != liveness_answer_data[0] || poison != 2'b00))
        problems.push_back("memory does not hold the data of core 0's snoop response after the clean");

      // the end of the clean within its bound
      snoop_time = liveness_offer.size() > 0 && liveness_answer.size() > 0 ?
          liveness_answer[0] - liveness_offer[0] : -1;
      write_time = liveness_aw_valid.size() > 0 && liveness_b.size() > 0 ?
          liveness_b[0] - liveness_aw_valid[0] : -1;
      fixed = LIVENESS_MNT_LOOKUPS * LIVENESS_MNT_SHARE + LIVENESS_SNOOP_FIXED;
      bound = longint'(fixed) + snoop_time + write_time;
      $display("LIVENESS %s of %h from cycle %0d to %0d: %0d SnoopDowngrade (offered at %s), %0d Upgrades accepted (%s), %0d granted (%s), %0d writebacks, done at %0d, bound %0d (S %0d, W %0d)",
               what, addr, start, window_end, liveness_downgrades, cycles_of(liveness_offer),
               liveness_upgrade_accept.size(), cycles_of(liveness_upgrade_accept),
               liveness_upgrade_grant.size(), cycles_of(liveness_upgrade_grant), writes, done,
               bound, snoop_time, write_time);
      if (done < 0)
        problems.push_back($sformatf("clean not done by cycle %0d, %0d cycles after MNT_CMD (STATUS %h, IRQ_STATUS %h)",
                                     window_end, window_end - start, status, irq_status));
      else if (snoop_time < 0 || write_time < 0)
        problems.push_back("bound of the clean not known, snoop response or writeback missing");
      else if (done - start > bound)
        problems.push_back($sformatf("clean done at cycle %0d, %0d cycles after MNT_CMD, bound %0d (%0d + S %0d + write %0d)",
                                     done, done - start, bound, fixed, snoop_time, write_time));
      if (done >= 0 && (status[1] || !irq_status[CSR_IRQ_MNT_DONE]))
        problems.push_back($sformatf("after the clean STATUS %h and IRQ_STATUS %h", status, irq_status));
      if (done >= 0 && liveness_b.size() > 0 && liveness_b[0] > done)
        problems.push_back($sformatf("clean done at cycle %0d before its write was answered at %0d",
                                     done, liveness_b[0]));

      // the Upgrade waits for the clean and is served from the state it left
      if (liveness_upgrade_accept.size() == 0)
        problems.push_back("core 0 sent no Upgrade after the clean's snoop");
      if (liveness_upgrade_grant.size() != 1)
        problems.push_back($sformatf("%0d Upgrade grants to core 0 (at %s), expected one",
                                     liveness_upgrade_grant.size(), cycles_of(liveness_upgrade_grant)));
      if (liveness_upgrade_grant.size() > 0) begin
        if (liveness_answer.size() == 0 || liveness_upgrade_grant[0] <= liveness_answer[0])
          problems.push_back($sformatf("Upgrade granted at cycle %0d, not after the clean's snoop response",
                                       liveness_upgrade_grant[0]));
        if (liveness_upgrade_state[0] != 2'(ST_E) || liveness_upgrade_data[0])
          problems.push_back($sformatf("Upgrade granted state %0d with data %0d, expected E without data",
                                       liveness_upgrade_state[0], liveness_upgrade_data[0]));
      end

      foreach (later[index]) problems.push_back(later[index]);
      foreach (problems[index]) fail(addr, {what, ": ", problems[index]});
      if (writes > 0)
        yl2_ref_window_final(longint'(line), memory, int'(poison), start, {what, ", memory"});
    endtask

    static task test_clean_upgrade();
      clean_upgrade(1'b0);
    endtask

    static task test_clean_upgrade_setway();
      clean_upgrade(1'b1);
    endtask

    // waits until the ports have been quiet for 32 cycles, at most limit cycles
    static task idle_within(input int limit, input string what, inout string problems[$]);
      longint start;
      start = cycle_count;
      repeat (3) @(posedge clk);
      while (idle_cycles < 32 && cycle_count < start + longint'(limit)) @(posedge clk);
      if (idle_cycles < 32)
        problems.push_back($sformatf("%s: ports not idle by cycle %0d, %0d cycles after %0d",
                                     what, cycle_count, limit, start));
    endtask

    // Core 0 holds line X in M and core 1 holds line Z of the same set in S. A clean of X by
    // address starts, and core 0 keeps the clean's SnoopDowngrade unaccepted for 24 cycles. The
    // L1 model queues its response as it takes a snoop and cannot hold it back, so the error is
    // placed in that hold instead: two bits of the sharer vector of Z's state word are flipped,
    // with Z's tag intact, before the snoop is answered and so before the clean's second lookup
    // reads the set.
    static task test_clean_lost_state();
      logic [41:0] line;
      logic [41:0] lost;
      logic [47:0] addr;
      logic [47:0] lost_addr;
      logic [41:0] others[LIVENESS_LOST_LINES];
      int way;
      int lost_way;
      logic [DIR_BITS-1:0] dir;
      logic [31:0] unused;
      logic [31:0] status;
      logic [31:0] irq_status;
      logic [31:0] log;
      logic [511:0] memory;
      logic [1:0] poison;
      logic [511:0] lost_memory;
      logic [1:0] lost_poison;
      longint fatal;
      bit error;
      bit held;
      longint start;
      longint offered;
      longint placed;
      longint done;
      longint window_end;
      longint snoop_time;
      longint lost_snoop_time;
      longint write_time;
      longint lost_write_time;
      longint bound;
      longint later_start;
      int fixed;
      int writes;
      int granted;
      string what;
      string problems[$];

      what = "clean of a line beside a lost state word";
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      line = fresh_line(0, LIVENESS_LOST_SET);
      lost = fresh_line(0, LIVENESS_LOST_SET);
      addr = {line, 6'd0};
      lost_addr = {lost, 6'd0};

      // Z shared by core 1 alone, X owned by core 0
      push(1, CMD_LOAD, lost_addr);
      wait_idle(16);
      push(2, CMD_LOAD, lost_addr);
      wait_idle(16);
      push(2, CMD_EVICT, lost_addr);
      push(0, CMD_STORE, addr);
      wait_idle(32);
      if (yl2_ref_l1_state(0, longint'(line)) != ST_M || !dir_lookup(line, way, dir)) begin
        fail(addr, $sformatf("%s set-up: X not held by core 0 in M and present in the L2", what));
        return;
      end
      if (yl2_ref_l1_state(1, longint'(lost)) != ST_S || yl2_ref_l1_state(2, longint'(lost)) != ST_I ||
          !dir_lookup(lost, lost_way, dir)) begin
        fail(lost_addr, $sformatf("%s set-up: Z not held by core 1 alone in S and present in the L2",
                                  what));
        return;
      end

      csr_tests::csr_write("ERR_LOG", 32'h1);
      csr_tests::csr_clear_status(32'h7F);
      csr_tests::csr_clear_counters();
      csr_tests::csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_MNT_DONE);
      csr_tests::csr_write("MNT_ADDR_LO", {addr[31:6], 6'd0});
      csr_tests::csr_write("MNT_ADDR_HI", {16'd0, addr[47:32]});
      clean_watch_start(line);
      liveness_lost_line = lost;
      liveness_lost_snoops = 0;
      liveness_lost_offered = 1'b0;
      liveness_lost_answer = -1;
      liveness_lost_aw_shown = 1'b0;
      liveness_lost_aw = -1;
      liveness_lost_b = -1;
      liveness_lost_writes = 0;
      liveness_lost_b_due = 1'b0;
      liveness_lost_on = 1'b1;

      // the clean, its snoop held by core 0
      snoop_ready_pct[0] = 0;
      csr_tests::csr_access(1'b1, csr_tests::csr_off("MNT_CMD"), 32'(CSR_MNT_CLEAN), 4'hF, unused,
                            error);
      start = cycle_count;
      if (error) problems.push_back("MNT_CMD refused while idle");
      offered = -1;
      while (cycle_count < start + longint'(LIVENESS_LOST_OFFER) && !liveness_offered) @(negedge clk);
      if (liveness_offered) offered = liveness_offer_cycle;

      // the error, while the SnoopDowngrade waits unaccepted
      placed = -1;
      held = 1'b0;
      if (offered >= 0) begin
        run_cycles(LIVENESS_LOST_HOLD);
        @(negedge clk);
        held = liveness_offered && liveness_downgrades == 0 && liveness_answer.size() == 0;
        yl2_ref_poison_beats(longint'(lost), 3);
        yl2_ref_state_lost(longint'(lost));
        csr_tests::csr_flip_state(0, LIVENESS_LOST_SET % SETS, lost_way * state_word_bits + 4);
        csr_tests::csr_flip_state(0, LIVENESS_LOST_SET % SETS, lost_way * state_word_bits + 9);
        placed = cycle_count;
      end
      snoop_ready_pct[0] = 100;
      if (offered < 0)
        problems.push_back($sformatf("no SnoopDowngrade of X offered to core 0 within %0d cycles of MNT_CMD, error not placed",
                                     LIVENESS_LOST_OFFER));
      else if (!held)
        problems.push_back($sformatf("SnoopDowngrade offered at cycle %0d no longer waiting at cycle %0d, error placed late",
                                     offered, placed));

      // the clean and the handling of Z, watched until both are over
      done = -1;
      while (cycle_count < start + longint'(LIVENESS_CLEAN_WATCH)) begin
        @(negedge clk);
        if (done < 0 && irq) done = cycle_count;
        if (done >= 0 && cycle_count >= done + longint'(LIVENESS_SETTLE) &&
            (liveness_lost_b >= 0 || cycle_count >= done + longint'(4 * LIVENESS_SETTLE)))
          break;
      end
      window_end = cycle_count;
      idle_within(LIVENESS_CLEAN_WATCH, "after the clean", problems);
      liveness_clean_on = 1'b0;
      liveness_lost_on = 1'b0;
      writes = liveness_aw_valid.size();
      memory_line(line, memory, poison);
      memory_line(lost, lost_memory, lost_poison);
      csr_tests::csr_read("STATUS", status);
      csr_tests::csr_read("IRQ_STATUS", irq_status);
      csr_tests::csr_counter(0, CSR_EV_STATE_FATAL, fatal);

      // X: one snoop, one writeback of the snooped data, kept in S
      if (liveness_downgrades != 1)
        problems.push_back($sformatf("%0d SnoopDowngrades of X to core 0 from cycle %0d to %0d (offered at %s), expected exactly one",
                                     liveness_downgrades, start, window_end, cycles_of(liveness_offer)));
      if (liveness_invalidates != 0)
        problems.push_back($sformatf("%0d SnoopInvalidates of X to core 0, expected none",
                                     liveness_invalidates));
      if (liveness_answer.size() == 0 || !liveness_answer_dirty[0])
        problems.push_back("no snoop response of X with the dirty data of core 0");
      if (writes != 1)
        problems.push_back($sformatf("%0d memory writes of X from cycle %0d to %0d, expected one",
                                     writes, start, window_end));
      if (liveness_answer.size() > 0 && liveness_answer_dirty[0] && writes > 0 &&
          (memory != liveness_answer_data[0] || poison != 2'b00))
        problems.push_back($sformatf("memory holds X with poison %b and %s core 0's snoop data after the clean",
                                     poison, memory == liveness_answer_data[0] ? "with" : "without"));
      if (yl2_ref_l1_state(0, longint'(line)) != ST_S)
        problems.push_back($sformatf("core 0 holds X in state %0d after the clean, expected S",
                                     yl2_ref_l1_state(0, longint'(line))));

      // the end of the clean within its bound
      snoop_time = liveness_offer.size() > 0 && liveness_answer.size() > 0 ?
          liveness_answer[0] - liveness_offer[0] : -1;
      write_time = liveness_aw_valid.size() > 0 && liveness_b.size() > 0 ?
          liveness_b[0] - liveness_aw_valid[0] : -1;
      lost_snoop_time = liveness_lost_answer >= 0 ? liveness_lost_answer - liveness_lost_offer : 0;
      lost_write_time = liveness_lost_b >= 0 ? liveness_lost_b - liveness_lost_aw : 0;
      fixed = LIVENESS_LOST_LOOKUPS * LIVENESS_MNT_SHARE + LIVENESS_LOST_SNOOPS * LIVENESS_SNOOP_FIXED;
      bound = longint'(fixed) + snoop_time + write_time + lost_snoop_time + lost_write_time;
      $display("LIVENESS %s: X %h, Z %h in way %0d (X in way %0d), MNT_CMD at %0d, SnoopDowngrade offered at %0d, error placed at %0d, answered at %s, done at %0d, bound %0d (S %0d, W %0d, Z snoop %0d, Z write %0d)",
               what, addr, lost_addr, lost_way, way, start, offered, placed,
               cycles_of(liveness_answer), done, bound, snoop_time, write_time, lost_snoop_time,
               lost_write_time);
      $display("LIVENESS %s: Z snooped %0d times, written %0d times with poison %b, %0d uncorrectable state rows counted, STATUS %h, IRQ_STATUS %h",
               what, liveness_lost_snoops, liveness_lost_writes, lost_poison, fatal, status,
               irq_status);
      if (done < 0)
        problems.push_back($sformatf("clean not done by cycle %0d, %0d cycles after MNT_CMD (STATUS %h, IRQ_STATUS %h)",
                                     window_end, window_end - start, status, irq_status));
      else if (snoop_time < 0 || write_time < 0)
        problems.push_back("bound of the clean not known, snoop response or writeback of X missing");
      else if (done - start > bound)
        problems.push_back($sformatf("clean done at cycle %0d, %0d cycles after MNT_CMD, bound %0d",
                                     done, done - start, bound));
      if (status[1] || !irq_status[CSR_IRQ_MNT_DONE])
        problems.push_back($sformatf("after the clean STATUS %h and IRQ_STATUS %h, expected maintenance idle and done",
                                     status, irq_status));
      if (done >= 0 && liveness_b.size() > 0 && liveness_b[0] > done)
        problems.push_back($sformatf("clean done at cycle %0d before the write of X was answered at %0d",
                                     done, liveness_b[0]));

      // Z: invalidated in every L1, written back poisoned, logged fatal
      if (liveness_lost_answer < 0)
        problems.push_back("core 1 never answered a snoop of Z");
      if (liveness_lost_writes != 1)
        problems.push_back($sformatf("%0d memory writes of Z, expected one", liveness_lost_writes));
      else if (lost_poison != 2'b11)
        problems.push_back($sformatf("Z written back with poison %b, expected 11", lost_poison));
      if (!irq_status[CSR_IRQ_FATAL])
        problems.push_back($sformatf("IRQ_STATUS %h without the fatal error bit", irq_status));
      if (irq_status[CSR_IRQ_OVERFLOW])
        problems.push_back($sformatf("IRQ_STATUS %h with the overflow bit for one error", irq_status));
      if (fatal < 1)
        problems.push_back("no uncorrectable state row counted in bank 0");
      foreach (problems[index]) fail(addr, {what, ": ", problems[index]});
      problems.delete();
      csr_tests::csr_expect_l1(lost_addr, 8'h00, ST_I, {what, ", Z"});
      csr_tests::csr_expect_log(CSR_LOG_FATAL, 0, lost_way, 0, lost_addr, 1'b1,
                                LIVENESS_LOST_SET % SETS, 0, {what, ", Z"});
      csr_tests::csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_FATAL);
      @(negedge clk);
      if (!irq) fail(lost_addr, {what, ": irq low with the fatal error bit enabled"});
      if (writes > 0)
        yl2_ref_window_final(longint'(line), memory, int'(poison), start, {what, ", memory"});

      // later requests of X and of other lines of the set
      for (int index = 0; index < LIVENESS_LOST_LINES; index++)
        others[index] = fresh_line(0, LIVENESS_LOST_SET);
      later_start = cycle_count;
      push(2, CMD_LOAD, addr);
      push(6, CMD_READ_UNCACHED, addr);
      for (int index = 0; index < LIVENESS_LOST_LINES; index++)
        push(4 + index % 2, CMD_LOAD, {others[index], 6'd0});
      granted = 0;
      while (cycle_count < later_start + longint'(LIVENESS_WATCH) &&
             granted < 2 + LIVENESS_LOST_LINES) begin
        csr_grant_t grant;
        @(negedge clk);
        granted = 0;
        if (csr_tests::csr_find_grant(2, line, later_start, grant)) granted++;
        if (csr_tests::csr_find_grant(6, line, later_start, grant)) granted++;
        for (int index = 0; index < LIVENESS_LOST_LINES; index++)
          if (csr_tests::csr_find_grant(4 + index % 2, others[index], later_start, grant)) granted++;
      end
      $display("LIVENESS %s: %0d of %0d later requests granted from cycle %0d to %0d, bound %0d cycles",
               what, granted, 2 + LIVENESS_LOST_LINES, later_start, cycle_count, LIVENESS_WATCH);
      if (granted < 2 + LIVENESS_LOST_LINES)
        problems.push_back($sformatf("%0d of %0d later requests granted within %0d cycles of cycle %0d",
                                     granted, 2 + LIVENESS_LOST_LINES, LIVENESS_WATCH, later_start));
      push(3, CMD_STORE, {line, 3'd5, 3'd0});
      idle_within(LIVENESS_WATCH, "after the later requests", problems);
      if (yl2_ref_l1_state(3, longint'(line)) != ST_M)
        problems.push_back($sformatf("store of core 3 to X after the clean left state %0d, expected M",
                                     yl2_ref_l1_state(3, longint'(line))));
      for (int index = 0; index < LIVENESS_LOST_LINES; index++) begin
        int other_way;
        if (yl2_ref_l1_state(4 + index % 2, longint'(others[index])) == ST_I)
          problems.push_back($sformatf("load of line %h by core %0d not held after its grant",
                                       {others[index], 6'd0}, 4 + index % 2));
        if (!dir_lookup(others[index], other_way, dir))
          problems.push_back($sformatf("line %h held by core %0d absent from the L2",
                                       {others[index], 6'd0}, 4 + index % 2));
        else if (other_way == lost_way)
          problems.push_back($sformatf("line %h allocated in way %0d, taken out of use",
                                       {others[index], 6'd0}, other_way));
      end
      foreach (problems[index]) fail(addr, {what, ": ", problems[index]});
      problems.delete();

      csr_tests::csr_write("ERR_LOG", 32'h1);
      csr_tests::csr_clear_status(32'h7F);
      csr_tests::csr_write("IRQ_ENABLE", 32'h0);

      // The end-of-test back door check would read the retired way as a present line, whose
      // words the specification leaves open, so the test ends here.
      for (int core = 0; core < CORES; core++) push(core, CMD_FLUSH, '0);
      idle_within(LIVENESS_WATCH, "after the flushes", problems);
      foreach (problems[index]) fail(addr, {what, ": ", problems[index]});
      finish(yl2_ref_errors() == 0, "reference model");
    endtask

    // partitioned misses

    static task partition_setup(input logic [31:0] class_map, input string mask_name);
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      csr_tests::csr_write("CLASS_MAP", class_map);
      csr_tests::csr_write(mask_name, 32'h0001);
      for (int bank = 0; bank < BANKS; bank++) begin
        memory_knobs(bank, 1, 100, 1'b0, 1'b0);
        wrorder_tests::write_latency(bank, 1);
      end
      wait_idle(16);
    endtask

    static function void log_start(input int bank, input int set);
      liveness_log_bank = bank;
      liveness_log_set = set;
      liveness_requests.delete();
      liveness_ar_shown = 1'b0;
      liveness_a_max = 0;
      liveness_r_max = 0;
      liveness_reads = 0;
      liveness_log_on = 1'b1;
    endfunction

    static function longint request_bound(input int requests);
      int each;
      each = LIVENESS_MISS_FIXED + liveness_a_max + liveness_r_max + LIVENESS_RETIRE;
      return longint'(requests * each);
    endfunction

    // every line of the set read once more, and kept in the class's way
    static task read_back(input logic [41:0] lines[4], input string what);
      longint start;
      start = cycle_count;
      for (int index = 0; index < 4; index++) push(4 + index, CMD_READ_UNCACHED, {lines[index], 6'd0});
      wait_idle(32);
      for (int index = 0; index < 4; index++) begin
        csr_grant_t grant;
        int way;
        logic [DIR_BITS-1:0] dir;
        if (!csr_tests::csr_find_grant(4 + index, lines[index], start, grant))
          fail({lines[index], 6'd0}, {what, ": read back not granted"});
        if (dir_lookup(lines[index], way, dir) && way != 0)
          fail({lines[index], 6'd0}, $sformatf("%s: line allocated in way %0d, mask 0001", what, way));
      end
    endtask

    // cores 0 to count - 1 each send one request to each of four lines, in rotated orders
    static function void push_rotated(input int count, input bit atomic, input logic [41:0] lines[4]);
      for (int core = 0; core < count; core++)
        for (int step = 0; step < 4; step++) begin
          int target;
          target = (core + step) % 4;
          if (atomic)
            push_atomic(core, {lines[target], 6'd0}, AMO_ADD, 1'b1,
                        (64'h1 << (4 * core + target)) | (64'(core + 1) << 32));
          else push_write(core, {lines[target], 6'd0}, '1, 1'b1);
        end
    endfunction

    static function int core_granted();
      int granted;
      granted = 0;
      foreach (liveness_requests[index]) if (liveness_requests[index].grant >= 0) granted++;
      return granted;
    endfunction

    // every request logged accepted and granted within the bound, and none missing
    static function int check_requests(input int expected, input longint bound, input string what);
      int late;
      if (liveness_requests.size() != expected)
        fail(0, $sformatf("%s: %0d of %0d core requests accepted by cycle %0d", what,
                          liveness_requests.size(), expected, cycle_count));
      late = 0;
      foreach (liveness_requests[index]) begin
        liveness_request_t request;
        request = liveness_requests[index];
        if (request.grant >= 0 && request.grant - request.accept <= bound) continue;
        late++;
        if (late > 4) continue;
        if (request.grant < 0)
          fail({request.line, 6'd0}, $sformatf(
               "%s: core %0d request accepted at cycle %0d not granted by cycle %0d, bound %0d cycles",
               what, request.core, request.accept, cycle_count, bound));
        else
          fail({request.line, 6'd0}, $sformatf(
               "%s: core %0d request accepted at cycle %0d granted at %0d, after %0d cycles, bound %0d",
               what, request.core, request.accept, request.grant, request.grant - request.accept,
               bound));
      end
      if (late > 0)
        fail(0, $sformatf("%s: %0d of %0d core requests late or not granted", what, late,
                          liveness_requests.size()));
      return late + expected - liveness_requests.size();
    endfunction

    // cores 0 to 3 each send one request to each of four lines of one set
    static task core_misses(input bit atomic, input int bank, input int set);
      logic [41:0] lines[4];
      longint start;
      longint bound;
      int granted;
      string what;
      if (atomic) what = $sformatf("Atomic misses to bank %0d set %0d", bank, set);
      else what = $sformatf("WriteUncached misses to bank %0d set %0d", bank, set);
      partition_setup(32'h0, "WAY_MASK0");
      for (int index = 0; index < 4; index++) lines[index] = fresh_line(bank, set);
      log_start(bank, set);
      push_rotated(4, atomic, lines);
      start = cycle_count;

      granted = 0;
      while (cycle_count < start + longint'(LIVENESS_WATCH) && granted < LIVENESS_REQUESTS) begin
        @(negedge clk);
        granted = core_granted();
      end
      liveness_log_on = 1'b0;
      bound = request_bound(LIVENESS_REQUESTS);
      $display("LIVENESS %s: %0d accepted, %0d granted by cycle %0d, bound %0d cycles per request (A %0d, R %0d, %0d reads)",
               what, liveness_requests.size(), granted, cycle_count, bound, liveness_a_max,
               liveness_r_max, liveness_reads);
      if (check_requests(LIVENESS_REQUESTS, bound, what) == 0) read_back(lines, what);
    endtask

    static task test_part_write_miss();
      core_misses(1'b0, 0, 20);
    endtask

    static task test_part_atomic_miss();
      core_misses(1'b1, 2, 24);
    endtask

    // Eight I/O writes, a full line and a partial one to each of four lines of one set, with the
    // class of source 8 given one way. Cores 0 to 2 send WriteUncached to the same lines in a
    // class of their own given the same way (+io_cores sets how many cores take part).
    static task test_part_io_write_miss();
      logic [41:0] lines[4];
      int serial[8];
      longint start;
      longint bound;
      int cores;
      int done;
      int late;
      int bank;
      int set;
      string what;
      if (!$value$plusargs("io_cores=%d", cores)) cores = 3;
      bank = 1;
      set = 28;
      what = $sformatf("I/O line writes and WriteUncached of %0d cores to bank %0d set %0d", cores,
                       bank, set);
      partition_setup(32'h1 << 16, "WAY_MASK1");
      csr_tests::csr_write("WAY_MASK0", 32'h0001);
      u_io.aw_pct = 100;
      u_io.w_pct = 100;
      u_io.bready_pct = 100;
      u_io.max_writes = 8;
      for (int index = 0; index < 4; index++) lines[index] = fresh_line(bank, set);
      log_start(bank, set);
      for (int round = 0; round < 2; round++)
        for (int index = 0; index < 4; index++) begin
          logic [47:0] base;
          int id;
          id = 4 * round + index;
          base = {lines[(index + round) % 4], 6'd0};
          if ((index + round) % 2 == 0)
            serial[id] = io_push_write(id, base, 1, 5, IO_INCR, IO_STRB_FULL);
          else serial[id] = io_push_write(id, base + 48'd8, 3, 3, IO_INCR, IO_STRB_FULL);
        end
      push_rotated(cores, 1'b0, lines);
      start = cycle_count;

      done = 0;
      while (cycle_count < start + longint'(LIVENESS_WATCH) &&
             (done < 8 || core_granted() < 4 * cores)) begin
        @(negedge clk);
        done = 0;
        foreach (serial[id]) if (u_io.is_done(serial[id])) done++;
      end
      liveness_log_on = 1'b0;
      bound = request_bound(8 + 4 * cores);
      $display("LIVENESS %s: %0d of 8 I/O writes answered, %0d of %0d core requests granted by cycle %0d, bound %0d cycles per request (A %0d, R %0d, %0d reads)",
               what, done, core_granted(), 4 * cores, cycle_count, bound, liveness_a_max,
               liveness_r_max, liveness_reads);

      late = 0;
      foreach (serial[id]) begin
        longint accepted;
        longint answered;
        logic [47:0] target;
        accepted = u_io.accept_cycle(serial[id]);
        answered = u_io.done_cycle(serial[id]);
        target = {u_io.line_at(serial[id], 0), 6'd0};
        if (accepted >= 0 && answered >= 0 && answered - accepted <= bound) continue;
        late++;
        if (accepted < 0)
          fail(target, $sformatf("%s: I/O write ID %0d never accepted by cycle %0d", what, id,
                                 cycle_count));
        else if (answered < 0)
          fail(target, $sformatf(
               "%s: I/O write ID %0d accepted at cycle %0d not answered by cycle %0d, bound %0d cycles",
               what, id, accepted, cycle_count, bound));
        else
          fail(target, $sformatf(
               "%s: I/O write ID %0d accepted at cycle %0d answered at %0d, after %0d cycles, bound %0d",
               what, id, accepted, answered, answered - accepted, bound));
      end
      late += check_requests(4 * cores, bound, what);
      u_io.max_writes = 6;
      if (late == 0) read_back(lines, what);
    endtask

    // held entries under load

    static function void wb_watch_start(input int bank);
      liveness_wb_bank = bank;
      liveness_wb_max = 0;
      liveness_wb_issued = 0;
      liveness_wb_answered = 0;
      liveness_wb_open = 0;
      liveness_wb_peak = 0;
      liveness_wb_shown = 1'b0;
      foreach (liveness_wb_started[id]) liveness_wb_started[id] = 1'b0;
      liveness_wb_on = 1'b1;
    endfunction

    static function void stream_start(input int bank, input int first, input int hot_pct);
      liveness_stream_bank = bank;
      liveness_stream_first = first;
      liveness_stream_hot_pct = hot_pct;
      liveness_stream_pushed = 0;
      liveness_stream_on = 1'b1;
    endfunction

    // every core request of the streams granted once they stop
    static task drain(input string what);
      bit done;
      longint start;
      string state;
      liveness_stream_on = 1'b0;
      start = cycle_count;
      wb_tests::wait_cores(32, LIVENESS_DRAIN, done);
      state = done ? "quiet" : "still busy";
      $display("LIVENESS %s: %0d stream commands, cores %s from cycle %0d to %0d", what,
               liveness_stream_pushed, state, start, cycle_count);
      if (!done) begin
        fail(0, $sformatf("%s: core requests not all granted within %0d cycles of the end of the stream at cycle %0d",
                          what, LIVENESS_DRAIN, start));
        dump_pending();
      end
    endtask

    // Core 0 holds line X of bank 0 in M and a clean of X by address starts while cores 1 to 7
    // store to fresh lines of the bank, whose sets are full of dirty lines by then.
    static task test_clean_dirty_stream();
      logic [41:0] line;
      logic [47:0] addr;
      int way;
      logic [DIR_BITS-1:0] dir;
      logic [31:0] unused;
      logic [31:0] status;
      logic [31:0] irq_status;
      logic [511:0] memory;
      logic [1:0] poison;
      bit error;
      longint warm_start;
      longint start;
      longint done;
      longint stream_end;
      longint snoop_time;
      longint write_time;
      longint bound;
      int fixed;
      int writes;
      int issued;
      int peak;
      int write_max;
      string what;
      string problems[$];

      what = "clean by address under a dirty-miss stream";
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, LIVENESS_STREAM_READ, 100, 1'b0, 1'b0);
      wrorder_tests::write_latency(0, LIVENESS_STREAM_B);
      for (int core = 1; core < CORES; core++) capacity[core] = LIVENESS_STREAM_CAPACITY;
      line = fresh_line(0, LIVENESS_CLEAN_SET);
      addr = {line, 6'd0};
      push(0, CMD_STORE, addr);
      wait_idle(32);
      if (yl2_ref_l1_state(0, longint'(line)) != ST_M || !dir_lookup(line, way, dir)) begin
        fail(addr, $sformatf("%s set-up: line not held by core 0 in M and present in the L2", what));
        return;
      end

      // the stream until every write slot of bank 0 is busy
      wb_watch_start(0);
      stream_start(0, 1, 0);
      warm_start = cycle_count;
      while (cycle_count < warm_start + longint'(LIVENESS_WARM_LIMIT) &&
             (liveness_wb_issued < LIVENESS_WARM_WRITES || liveness_wb_open < LIVENESS_WRITE_SLOTS))
        @(negedge clk);
      $display("LIVENESS %s: stream from cycle %0d, %0d writes of bank 0 issued and %0d outstanding by cycle %0d",
               what, warm_start, liveness_wb_issued, liveness_wb_open, cycle_count);
      if (liveness_wb_open < LIVENESS_WRITE_SLOTS) begin
        fail(addr, $sformatf("%s set-up: %0d of %0d write slots of bank 0 busy after %0d cycles of stream",
                             what, liveness_wb_open, LIVENESS_WRITE_SLOTS, LIVENESS_WARM_LIMIT));
        drain(what);
        return;
      end

      // the clean, with the stream going on
      wb_watch_start(0);
      csr_tests::csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_MNT_DONE);
      csr_tests::csr_write("MNT_ADDR_LO", {addr[31:6], 6'd0});
      csr_tests::csr_write("MNT_ADDR_HI", {16'd0, addr[47:32]});
      clean_watch_start(line);
      csr_tests::csr_access(1'b1, csr_tests::csr_off("MNT_CMD"), 32'(CSR_MNT_CLEAN), 4'hF, unused,
                            error);
      start = cycle_count;
      if (error) problems.push_back("MNT_CMD refused");
      done = -1;
      while (done < 0 && cycle_count < start + longint'(LIVENESS_STREAM_LIMIT)) begin
        @(negedge clk);
        if (irq) done = cycle_count;
      end
      liveness_stream_on = 1'b0;
      stream_end = cycle_count;
      issued = liveness_wb_issued;
      peak = liveness_wb_peak;
      write_max = liveness_wb_max;

      // the end of the clean once the stream has stopped
      while (done < 0 && cycle_count < stream_end + longint'(LIVENESS_DRAIN)) begin
        @(negedge clk);
        if (irq) done = cycle_count;
      end
      drain(what);
      liveness_clean_on = 1'b0;
      liveness_wb_on = 1'b0;
      writes = liveness_aw_valid.size();
      memory_line(line, memory, poison);
      csr_tests::csr_read("STATUS", status);
      csr_tests::csr_read("IRQ_STATUS", irq_status);
      csr_tests::csr_clear_status(32'h1 << CSR_IRQ_MNT_DONE);
      csr_tests::csr_write("IRQ_ENABLE", 32'h0);

      // Bound: three maintenance lookups (the first, the second that finds no writeback entry,
      // and its repeat), each within the 16-cycle share, the Atomic hit with snoops (30 + S) and
      // the clean's own write W, as in clean_upgrade. On top comes the wait
      // for a writeback entry. Writes leave in order of readiness, so at the worst every one of
      // the 32 writeback entries is busy when the second lookup parks and those entries drain
      // through the 16 write slots in two rounds of the longest AW-to-B time seen.
      snoop_time = liveness_offer.size() > 0 && liveness_answer.size() > 0 ?
          liveness_answer[0] - liveness_offer[0] : -1;
      write_time = liveness_aw_valid.size() > 0 && liveness_b.size() > 0 ?
          liveness_b[0] - liveness_aw_valid[0] : -1;
      fixed = (LIVENESS_MNT_LOOKUPS + 1) * LIVENESS_MNT_SHARE + LIVENESS_SNOOP_FIXED;
      bound = longint'(fixed) + snoop_time + write_time + longint'(2 * write_max);
      $display("LIVENESS %s of %h: MNT_CMD at cycle %0d, stream stopped at %0d, done at %0d, bound %0d (S %0d, W %0d, longest write %0d), %0d SnoopDowngrade (offered at %s, answered at %s), %0d writes of X (AW at %s, B at %s), bank 0 issued %0d writes with up to %0d outstanding while the stream ran",
               what, addr, start, stream_end, done, bound, snoop_time, write_time, write_max,
               liveness_downgrades, cycles_of(liveness_offer), cycles_of(liveness_answer), writes,
               cycles_of(liveness_aw_valid), cycles_of(liveness_b), issued, peak);

      if (peak < LIVENESS_WRITE_SLOTS)
        problems.push_back($sformatf("bank 0 had at most %0d of %0d writes outstanding while the stream ran, stream too light",
                                     peak, LIVENESS_WRITE_SLOTS));
      if (done < 0)
        problems.push_back($sformatf("clean not done by cycle %0d, %0d cycles after MNT_CMD (STATUS %h, IRQ_STATUS %h)",
                                     cycle_count, cycle_count - start, status, irq_status));
      else if (snoop_time < 0 || write_time < 0)
        problems.push_back("bound of the clean not known, snoop response or writeback of X missing");
      else if (done - start > bound)
        problems.push_back($sformatf("clean done at cycle %0d, %0d cycles after MNT_CMD at %0d, bound %0d (%0d + S %0d + W %0d + 2 x %0d), %s",
                                     done, done - start, start, bound, fixed, snoop_time, write_time,
                                     write_max, done > stream_end ? "after the stream stopped" :
                                     "while the stream ran"));
      if (done >= 0 && (status[1] || !irq_status[CSR_IRQ_MNT_DONE]))
        problems.push_back($sformatf("after the clean STATUS %h and IRQ_STATUS %h", status, irq_status));
      if (done >= 0 && liveness_b.size() > 0 && liveness_b[0] > done)
        problems.push_back($sformatf("clean done at cycle %0d before its write was answered at %0d",
                                     done, liveness_b[0]));

      // X snooped once and its dirty data written to memory once
      if (liveness_downgrades != 1)
        problems.push_back($sformatf("%0d SnoopDowngrades of X to core 0, expected exactly one",
                                     liveness_downgrades));
      if (liveness_invalidates != 0)
        problems.push_back($sformatf("%0d SnoopInvalidates of X to core 0, expected none",
                                     liveness_invalidates));
      if (liveness_answer.size() == 0 || !liveness_answer_dirty[0])
        problems.push_back("no snoop response of X with the dirty data of core 0");
      if (writes != 1)
        problems.push_back($sformatf("%0d memory writes of X from cycle %0d to %0d, expected one",
                                     writes, start, cycle_count));
      if (liveness_answer.size() > 0 && liveness_answer_dirty[0] && writes > 0 &&
          (memory != liveness_answer_data[0] || poison != 2'b00))
        problems.push_back($sformatf("memory holds X with poison %b and %s core 0's snoop data after the clean",
                                     poison, memory == liveness_answer_data[0] ? "with" : "without"));
      if (yl2_ref_l1_state(0, longint'(line)) != ST_S)
        problems.push_back($sformatf("core 0 holds X in state %0d after the clean, expected S",
                                     yl2_ref_l1_state(0, longint'(line))));

      foreach (problems[index]) fail(addr, {what, ": ", problems[index]});
      if (writes > 0)
        yl2_ref_window_final(longint'(line), memory, int'(poison), start, {what, ", memory"});
      wrorder_tests::write_latency(0, 20);
      for (int core = 1; core < CORES; core++) capacity[core] = 64;
    endtask

    // cores 0 to 3 each send one request to each of four lines, in rotated orders, WriteUncached
    // to lines 0 and 2 and Atomic adds to lines 1 and 3
    static function void push_mixed(input logic [41:0] lines[4]);
      for (int core = 0; core < 4; core++)
        for (int step = 0; step < 4; step++) begin
          int target;
          target = (core + step) % 4;
          if (target % 2 == 1)
            push_atomic(core, {lines[target], 6'd0}, AMO_ADD, 1'b1,
                        (64'h1 << (4 * core + target)) | (64'(core + 1) << 32));
          else push_write(core, {lines[target], 6'd0}, '1, 1'b1);
        end
    endfunction

    // Cores 0 to 3 are in class 0, which may allocate way 0 alone, and send WriteUncached and
    // Atomic requests to four lines of one set of bank 0. Cores 4 to 7 are in class 1 (ways 1 to
    // 15) and keep loads of lines the L2 holds and stores of fresh lines of the bank coming,
    // while they take grants in 30% of cycles (+grant_ready sets the figure).
    static task test_held_replay_load();
      logic [41:0] lines[LIVENESS_LOAD_ROUNDS][4];
      longint start;
      longint bound;
      int granted;
      int late;
      int set;
      int ready;
      string what;

      if (!$value$plusargs("grant_ready=%d", ready)) ready = LIVENESS_GRANT_READY;
      csr_tests::csr_write("PREF_CTRL", 32'h0);
      csr_tests::csr_write("CLASS_MAP", 32'h0000_5500);
      csr_tests::csr_write("WAY_MASK0", 32'h0001);
      csr_tests::csr_write("WAY_MASK1", 32'hFFFE);
      for (int bank = 0; bank < BANKS; bank++) begin
        memory_knobs(bank, LIVENESS_STREAM_READ, 100, 1'b0, 1'b0);
        wrorder_tests::write_latency(bank, LIVENESS_STREAM_READ);
      end
      liveness_hot.delete();
      for (int index = 0; index < LIVENESS_HOT_LINES; index++) begin
        liveness_hot.push_back(fresh_line(0, 3 * index + 1));
        push(4 + index % 4, CMD_LOAD, {liveness_hot[index], 6'd0});
      end
      wait_idle(32);

      for (int core = 4; core < CORES; core++) begin
        capacity[core] = LIVENESS_STREAM_CAPACITY;
        grant_ready_pct[core] = ready;
      end
      stream_start(0, 4, LIVENESS_HOT_PCT);
      run_cycles(500);

      late = 0;
      for (int round = 0; round < LIVENESS_LOAD_ROUNDS; round++) begin
        set = LIVENESS_LOAD_SET + 8 * round;
        what = $sformatf("WriteUncached and Atomic misses to bank 0 set %0d under load", set % SETS);
        for (int index = 0; index < 4; index++) lines[round][index] = fresh_line(0, set);
        log_start(0, set % SETS);

        // Reads issued before the round are timed from its start, so that R is not taken from
        // a stale record.
        foreach (liveness_ar_cycle[id]) liveness_ar_cycle[id] = cycle_count;
        push_mixed(lines[round]);
        start = cycle_count;
        granted = 0;
        while (cycle_count < start + longint'(LIVENESS_LOAD_WATCH) && granted < LIVENESS_REQUESTS) begin
          @(negedge clk);
          granted = core_granted();
        end
        liveness_log_on = 1'b0;

        // Bound: each request may need a miss of its own after the one before it has retired,
        // as in part_write_miss (25 + A + R + 34), and its entry may then stay held for the
        // 128-cycle release that the liveness proof assumes.
        bound = request_bound(LIVENESS_REQUESTS) + longint'(LIVENESS_REQUESTS * LIVENESS_RELEASE);
        $display("LIVENESS %s: %0d accepted, %0d granted by cycle %0d, bound %0d cycles per request (A %0d, R %0d, %0d reads), longest %0d cycles",
                 what, liveness_requests.size(), granted, cycle_count, bound, liveness_a_max,
                 liveness_r_max, liveness_reads, longest_request());
        late += check_requests(LIVENESS_REQUESTS, bound, what);
      end

      drain("held replays under load");
      for (int core = 4; core < CORES; core++) begin
        capacity[core] = 64;
        grant_ready_pct[core] = 100;
      end
      liveness_hot.delete();
      if (late == 0)
        for (int round = 0; round < LIVENESS_LOAD_ROUNDS; round++)
          read_back(lines[round], $sformatf("held replays under load, round %0d", round));
    endtask

    static function longint longest_request();
      longint longest;
      longest = 0;
      foreach (liveness_requests[index])
        if (liveness_requests[index].grant >= 0 &&
            liveness_requests[index].grant - liveness_requests[index].accept > longest)
          longest = liveness_requests[index].grant - liveness_requests[index].accept;
      return longest;
    endfunction

  endclass

  `TB_TEST(clean_upgrade, liveness_tests::test_clean_upgrade())
  `TB_TEST(clean_upgrade_setway, liveness_tests::test_clean_upgrade_setway())
  `TB_TEST(clean_lost_state, liveness_tests::test_clean_lost_state())
  `TB_TEST(part_write_miss, liveness_tests::test_part_write_miss())
  `TB_TEST(part_atomic_miss, liveness_tests::test_part_atomic_miss())
  `TB_TEST(part_io_write_miss, liveness_tests::test_part_io_write_miss())
  `TB_TEST(clean_dirty_stream, liveness_tests::test_clean_dirty_stream())
  `TB_TEST(held_replay_load, liveness_tests::test_held_replay_load())
