  // A line is read through the back door only once it has been quiet for INCL_QUIET cycles, with
  // no message of it open at any core port and no memory read of its set outstanding. A miss
  // writes its directory word up to 34 cycles after its last R beat, and a snoop's outcome lands
  // with the completion of the transaction that sent it, so the array lags the ports until then.
  localparam longint INCL_QUIET = 64;
  localparam int INCL_IDLE = 32;
  localparam longint INCL_POLL = 8;

  bit incl_on = 1'b0;
  longint incl_release = -1;

  // port messages in flight per line
  bit incl_req_beat[CORES];
  bit incl_srsp_beat[CORES];
  int incl_open[logic [41:0]];
  longint incl_last[logic [41:0]];
  longint incl_due[logic [41:0]];
  bit incl_lost[logic [44:0]];

  // memory reads per set
  int incl_set_reads[BANKS*SETS];
  longint incl_set_end[BANKS*SETS];
  int incl_read_set[BANKS][32];

  // statistics
  longint incl_events = 0;
  longint incl_line_checks = 0;
  longint incl_idle_checks = 0;
  longint incl_idle_lines = 0;
  longint incl_idle_skipped = 0;
  longint incl_excused_evict = 0;
  longint incl_excused_lost = 0;

  class tb_incl_check;

    static function int set_index(input logic [41:0] line);
      return int'(line[1:0]) * SETS + int'((line >> 2) & 42'(SETS - 1));
    endfunction

    static function void clear();
      incl_req_beat = '{default: 1'b0};
      incl_srsp_beat = '{default: 1'b0};
      incl_open.delete();
      incl_last.delete();
      incl_due.delete();
      incl_lost.delete();
      for (int index = 0; index < BANKS * SETS; index++) begin
        incl_set_reads[index] = 0;
        incl_set_end[index] = 0;
      end
      incl_release = -1;
    endfunction

    static function void touch(input logic [41:0] line);
      incl_last[line] = cycle_count;
    endfunction

    static function void open(input logic [41:0] line, input int delta);
      int count;
      count = (incl_open.exists(line) ? incl_open[line] : 0) + delta;
      if (count > 0) incl_open[line] = count;
      else incl_open.delete(line);
    endfunction

    static function void schedule(input logic [41:0] line);
      incl_events++;
      if (!incl_due.exists(line)) incl_due[line] = cycle_count + INCL_QUIET;
    endfunction

    // an eviction queued in the L1 model and not yet accepted
    static function bit evicting(input int core, input logic [41:0] line);
      tb_l1_model model;
      case (core)
        0: model = gen_l1[0].u_l1.model;
        1: model = gen_l1[1].u_l1.model;
        2: model = gen_l1[2].u_l1.model;
        3: model = gen_l1[3].u_l1.model;
        4: model = gen_l1[4].u_l1.model;
        5: model = gen_l1[5].u_l1.model;
        6: model = gen_l1[6].u_l1.model;
        default: model = gen_l1[7].u_l1.model;
      endcase
      if (!model.pending.exists(line)) return 1'b0;
      return model.pending[line].opcode == OPC_EVICT_CLEAN ||
          model.pending[line].opcode == OPC_EVICT_DIRTY;
    endfunction

    // first cycle at which the line may be read, or now when it is quiet
    static function longint quiet_at(input logic [41:0] line);
      longint at;
      int set;
      if (incl_open.exists(line)) return cycle_count + INCL_POLL;
      set = set_index(line);
      if (incl_set_reads[set] > 0) return cycle_count + INCL_POLL;
      at = incl_release + longint'(SETS) + INCL_QUIET;
      if (incl_last.exists(line) && incl_last[line] + INCL_QUIET > at)
        at = incl_last[line] + INCL_QUIET;
      if (incl_set_end[set] + INCL_QUIET > at) at = incl_set_end[set] + INCL_QUIET;
      return at;
    endfunction

    // both directions for one line and every core
    static function void check_line(input logic [41:0] line, input string where);
      bit found;
      int way;
      logic [DIR_BITS-1:0] dir;
      longint addr;
      addr = longint'({line, 6'd0});
      found = tb_backdoor::dir_lookup(line, way, dir);
      incl_line_checks++;
      if (found && dir[14] && dir[10:3] != 8'(1 << dir[13:11]))
        yl2_ref_fail(int'(dir[13:11]), addr, $sformatf(
                     "%s: owner %0d recorded with sharers %b", where, dir[13:11], dir[10:3]));
      for (int core = 0; core < CORES; core++) begin
        int state;
        bit sharer;
        bit owner;
        state = yl2_ref_l1_state(core, longint'(line));
        sharer = found && dir[3+core];
        owner = found && dir[14] && int'(dir[13:11]) == core;
        if (state != ST_I && !found)
          yl2_ref_fail(core, addr, $sformatf("%s: line held in an L1 is not in the L2", where));
        else if (state != ST_I && !sharer)
          yl2_ref_fail(core, addr, $sformatf(
                       "%s: sharer bit clear for a core holding the line (dir %h)", where, dir));
        else if (state >= ST_E && !owner)
          yl2_ref_fail(core, addr, $sformatf(
                       "%s: owner not recorded for a core holding E or M (dir %h)", where, dir));
        if ((sharer && state == ST_I) || (owner && state < ST_E)) begin
          if (evicting(core, line)) incl_excused_evict++;
          else if (incl_lost.exists({3'(core), line})) incl_excused_lost++;
          else if (sharer && state == ST_I)
            yl2_ref_fail(core, addr, $sformatf(
                         "%s: sharer bit set for a core that does not hold the line (dir %h)",
                         where, dir));
          else
            yl2_ref_fail(core, addr, $sformatf(
                         "%s: owner recorded for a core not holding E or M (dir %h)", where,
                         dir));
        end
      end
    endfunction

    static function void check_due();
      logic [41:0] ready[$];
      foreach (incl_due[line]) if (incl_due[line] <= cycle_count) ready.push_back(line);
      foreach (ready[index]) begin
        longint at;
        at = quiet_at(ready[index]);
        if (at > cycle_count) begin
          incl_due[ready[index]] = at;
          continue;
        end
        incl_due.delete(ready[index]);
        check_line(ready[index], "line check");
        if (!incl_open.exists(ready[index])) incl_last.delete(ready[index]);
      end
    endfunction

    // every line with a sharer or owner in the arrays and every line an L1 holds
    static function void check_all();
      bit lines[logic [41:0]];
      int count;
      if (cycle_count < incl_release + longint'(SETS) + INCL_QUIET) return;
      incl_idle_checks++;
      for (int bank = 0; bank < BANKS; bank++)
        for (int set = 0; set < SETS; set++) begin
          logic [41:0] way_lines[16];
          logic [DIR_BITS-1:0] dirs[16];
          logic [15:0] valid;
          tb_backdoor::set_entries(bank, set, way_lines, dirs, valid);
          for (int way = 0; way < 16; way++)
            if (valid[way] && (dirs[way][10:3] != '0 || dirs[way][14])) lines[way_lines[way]] = 1'b1;
        end
      count = yl2_ref_line_count();
      for (int index = 0; index < count; index++) begin
        logic [41:0] line;
        line = 42'(yl2_ref_line_at(index));
        for (int core = 0; core < CORES; core++)
          if (yl2_ref_l1_state(core, longint'(line)) != ST_I) begin
            lines[line] = 1'b1;
            break;
          end
      end
      foreach (lines[line]) begin
        if (quiet_at(line) > cycle_count) begin
          incl_idle_skipped++;
          schedule(line);
          continue;
        end
        incl_idle_lines++;
        check_line(line, "idle check");
      end
    endfunction

    static function void report();
      $display("INCL %0d events, %0d line checks, %0d idle checks of %0d lines (%0d lines not yet quiet), stale bits excused: %0d queued evictions, %0d snoops answered from the eviction buffer, %0d checks pending",
               incl_events, incl_line_checks, incl_idle_checks, incl_idle_lines, incl_idle_skipped,
               incl_excused_evict, incl_excused_lost, incl_due.size());
    endfunction

  endclass

  initial if ($test$plusargs("incl_check")) incl_on = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (incl_release >= 0 || incl_due.size() > 0) tb_incl_check::clear();
    end else if (incl_on && backdoor_on) begin
      if (incl_release < 0) incl_release = cycle_count;

      // core ports
      for (int core = 0; core < CORES; core++) begin
        logic [41:0] line;
        if (core_req_valid[core] && core_req_ready[core]) begin
          line = core_req_addr[core*48+6+:42];
          if (!incl_req_beat[core]) begin
            tb_incl_check::open(line, 1);
            tb_incl_check::touch(line);
            if (core_req_opcode[core*4+:4] == OPC_EVICT_CLEAN ||
                core_req_opcode[core*4+:4] == OPC_EVICT_DIRTY)
              tb_incl_check::schedule(line);
          end
          incl_req_beat[core] = !core_req_last[core];
        end
        if (core_snp_valid[core] && core_snp_ready[core]) begin
          line = core_snp_line[core*42+:42];
          tb_incl_check::open(line, 1);
          tb_incl_check::touch(line);
          tb_incl_check::schedule(line);
          if (tb_incl_check::evicting(core, line)) incl_lost[{3'(core), line}] = 1'b1;
        end
        if (core_srsp_valid[core] && core_srsp_ready[core]) begin
          line = core_srsp_line[core*42+:42];
          if (!incl_srsp_beat[core]) begin
            tb_incl_check::open(line, -1);
            tb_incl_check::touch(line);
          end
          incl_srsp_beat[core] = !core_srsp_last[core];
        end
        if (core_gnt_valid[core] && core_gnt_ready[core] && core_gnt_last[core]) begin
          line = core_gnt_line[core*42+:42];
          tb_incl_check::touch(line);
          tb_incl_check::schedule(line);
          if (core_gnt_state[core*2+:2] == 2'(ST_S) || core_gnt_state[core*2+:2] == 2'(ST_E)) begin
            incl_lost.delete({3'(core), line});
          end else begin
            tb_incl_check::open(line, -1);
          end
        end
        if (core_ack_valid[core] && core_ack_ready[core]) begin
          line = core_ack_line[core*42+:42];
          tb_incl_check::open(line, -1);
          tb_incl_check::touch(line);
        end
      end

      // memory reads hold their set, writebacks are evictions from the L2
      for (int bank = 0; bank < BANKS; bank++) begin
        if (m_axi_arvalid[bank] && m_axi_arready[bank]) begin
          int set;
          set = tb_incl_check::set_index(m_axi_araddr[bank*48+6+:42]);
          incl_set_reads[set]++;
          incl_read_set[bank][int'(m_axi_arid[bank*5+:5])] = set;
        end
        if (m_axi_rvalid[bank] && m_axi_rready[bank] && m_axi_rlast[bank]) begin
          int set;
          set = incl_read_set[bank][int'(m_axi_rid[bank*5+:5])];
          if (incl_set_reads[set] > 0) incl_set_reads[set]--;
          incl_set_end[set] = cycle_count;
        end
        if (m_axi_awvalid[bank] && m_axi_awready[bank])
          tb_incl_check::schedule(m_axi_awaddr[bank*48+6+:42]);
      end

      tb_incl_check::check_due();
      if (idle_cycles == INCL_IDLE) tb_incl_check::check_all();
    end
  end

  final if (incl_on) tb_incl_check::report();
