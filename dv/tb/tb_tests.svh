  // directory set-ups, core 0 is the requester
  localparam int SETUP_MISS = 0;
  localparam int SETUP_CLEAN = 1;
  localparam int SETUP_DIRTY = 2;
  localparam int SETUP_OTHERS = 3;
  localparam int SETUP_OWNER_E = 4;
  localparam int SETUP_OWNER_M = 5;
  localparam int SETUP_SELF_ONLY = 6;
  localparam int SETUP_SELF_OTHERS = 7;
  localparam int SETUP_SELF_E = 8;
  localparam int SETUP_SELF_M = 9;

  // requests of core 0
  localparam int ASK_LOAD = 0;
  localparam int ASK_STORE = 1;
  localparam int ASK_EVICT = 2;
  localparam int ASK_EVICT_CLEAN_ANYWAY = 3;
  localparam int ASK_EVICT_DIRTY_ANYWAY = 4;
  localparam int ASK_READ_UNCACHED = 5;
  localparam int ASK_WRITE_PART = 6;
  localparam int ASK_WRITE_FULL = 7;
  localparam int ASK_ATOMIC = 8;

  localparam int ANY = -1;
  localparam int NONE = -1;
  localparam int SKIP = -2;

  longint next_tag = 64;
  int scenario_count = 0;

  // tags of the random pool: small and counted, or drawn over every tag bit
  bit pool_wide = 1'b0;
  bit pool_lines[logic [41:0]];
  longint pool_next_tag = 200000;

  // scenario helpers, compiled once as class methods
  class tb_scenario;

    static function logic [47:0] fresh_address(input int word);
      int bank;
      int set;
      bank = scenario_count % BANKS;
      set = (scenario_count * 7 + 3) % SETS;
      scenario_count++;
      next_tag++;
      return address(bank, set, next_tag, word);
    endfunction

    static task setup_line(input logic [47:0] addr, input int setup);
      case (setup)
        SETUP_CLEAN: begin
          push(1, CMD_LOAD, addr);
          push(1, CMD_EVICT, addr);
        end
        SETUP_DIRTY: begin
          push(1, CMD_STORE, addr);
          push(1, CMD_EVICT, addr);
        end
        SETUP_OTHERS: begin
          push(1, CMD_LOAD, addr);
          wait_idle(8);
          push(2, CMD_LOAD, addr);
        end
        SETUP_OWNER_E: push(1, CMD_LOAD, addr);
        SETUP_OWNER_M: push(1, CMD_STORE, addr);
        SETUP_SELF_ONLY: begin
          push(0, CMD_LOAD, addr);
          wait_idle(8);
          push(1, CMD_LOAD, addr);
          wait_idle(8);
          push(1, CMD_EVICT, addr);
        end
        SETUP_SELF_OTHERS: begin
          push(0, CMD_LOAD, addr);
          wait_idle(8);
          push(1, CMD_LOAD, addr);
        end
        SETUP_SELF_E: push(0, CMD_LOAD, addr);
        SETUP_SELF_M: push(0, CMD_STORE, addr);
        default: ;
      endcase
      wait_idle(20);
    endtask

    static function void ask(input int core, input int kind, input logic [47:0] addr);
      case (kind)
        ASK_LOAD: push(core, CMD_LOAD, addr);
        ASK_STORE: push(core, CMD_STORE, addr);
        ASK_EVICT: push(core, CMD_EVICT, addr);
        ASK_EVICT_CLEAN_ANYWAY: push_evict_anyway(core, addr, 1'b0);
        ASK_EVICT_DIRTY_ANYWAY: push_evict_anyway(core, addr, 1'b1);
        ASK_READ_UNCACHED: push(core, CMD_READ_UNCACHED, addr);
        ASK_WRITE_PART: push_write(core, addr, 64'h0000_0000_F0F0_0FF1, 1'b0);
        ASK_WRITE_FULL: push_write(core, addr, '1, 1'b1);
        default: push_atomic(core, addr, AMO_ADD, 1'b1, 64'h0000_0001_0000_0003);
      endcase
    endfunction

    // one row of the grant table: set up, request, compare the directory, read back
    static task grant_case(input int kind, input int setup, input int sharers, input int owner,
                              input int dirty);
      logic [47:0] addr;
      string what;
      addr = fresh_address(scenario_count % 8);
      what = $sformatf("grant table request %0d set-up %0d", kind, setup);
      setup_line(addr, setup);
      ask(0, kind, addr);
      wait_idle(20);
      if (sharers != SKIP) check_dir(addr, 8'(sharers), owner, dirty, what);
      push(3, CMD_READ_UNCACHED, addr);
      wait_idle(20);
    endtask

    static function int crossing_kind(input int index);
      case (index)
        0: return ASK_LOAD;
        1: return ASK_STORE;
        2: return ASK_READ_UNCACHED;
        3: return ASK_WRITE_PART;
        default: return ASK_ATOMIC;
      endcase
    endfunction

    static task wait_core_limit(input int core, input int limit);
      repeat (2) @(posedge clk);
      for (int count = 0; count < limit && core_busy[core]; count++) @(posedge clk);
    endtask

    static function void random_pool(input int lines, input int hot_sets);
      for (int index = 0; index < lines; index++) begin
        int bank;
        int set;
        bank = int'($urandom_range(BANKS - 1));
        if (hot_sets > 0) set = int'($urandom_range(hot_sets - 1)) * 5 % SETS;
        else set = int'($urandom_range(SETS - 1));
        if (pool_wide) pool.push_back(unique_line(bank, set));
        else pool.push_back(make_line(bank, set, longint'(index) + 1000, SET_BITS));
      end
    endfunction

    static function logic [41:0] unique_line(input int bank, input int set);
      logic [41:0] line;
      do begin
        longint tag;
        if (pool_wide) tag = longint'({$urandom, $urandom}) & ((longint'(1) << TAG_BITS) - 1);
        else tag = pool_next_tag++;
        line = make_line(bank, set, tag, SET_BITS);
      end while (pool_lines.exists(line));
      pool_lines[line] = 1'b1;
      return line;
    endfunction

    // more lines than a set holds, crowded into a few sets of every bank
    static function void hot_pool(input int lines, input int sets);
      int chosen[BANKS][$];
      for (int bank = 0; bank < BANKS; bank++)
        for (int index = 0; index < sets; index++)
          chosen[bank].push_back(int'($urandom_range(SETS - 1)));
      for (int index = 0; index < lines; index++) begin
        int bank;
        bank = index % BANKS;
        pool.push_back(unique_line(bank, chosen[bank][$urandom_range(sets - 1)]));
      end
    endfunction

  endclass

  function automatic logic [47:0] fresh_address(input int word);
    return tb_scenario::fresh_address(word);
  endfunction

  task automatic setup_line(input logic [47:0] addr, input int setup);
    tb_scenario::setup_line(addr, setup);
  endtask

  function automatic void ask(input int core, input int kind, input logic [47:0] addr);
    tb_scenario::ask(core, kind, addr);
  endfunction

  task automatic grant_case(input int kind, input int setup, input int sharers, input int owner,
                            input int dirty);
    tb_scenario::grant_case(kind, setup, sharers, owner, dirty);
  endtask

  function automatic int crossing_kind(input int index);
    return tb_scenario::crossing_kind(index);
  endfunction

  task automatic wait_core_limit(input int core, input int limit);
    tb_scenario::wait_core_limit(core, limit);
  endtask

  function automatic void random_pool(input int lines, input int hot_sets);
    tb_scenario::random_pool(lines, hot_sets);
  endfunction

  function automatic logic [41:0] unique_line(input int bank, input int set);
    return tb_scenario::unique_line(bank, set);
  endfunction

  function automatic void hot_pool(input int lines, input int sets);
    tb_scenario::hot_pool(lines, sets);
  endfunction
