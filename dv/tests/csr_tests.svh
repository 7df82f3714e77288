  import "DPI-C" function int yl2_csr_header_check();
  import "DPI-C" function int yl2_csr_header_present();
  import "DPI-C" function int yl2_csr_offset(input string name);
  import "DPI-C" function int yl2_csr_counter_offset(
    input int bank,
    input int event_index,
    input int high
  );
  import "DPI-C" function int yl2_csr_count();
  import "DPI-C" function string yl2_csr_name_at(input int index);
  import "DPI-C" function int yl2_csr_access_at(input int index);
  import "DPI-C" function int yl2_csr_reset_at(
    input int index,
    input int sets_log2,
    input int pref_en,
    input int part_en,
    input int amo_en,
    input int iop_en
  );
  import "DPI-C" function int yl2_csr_writable_at(
    input int index,
    input int pref_en,
    input int part_en
  );
  import "DPI-C" function int yl2_csr_mapped(input int offset);
  import "DPI-C" function void yl2_ref_set_line(
    input longint line,
    input bit [511:0] data,
    input int poison
  );
  import "DPI-C" function void yl2_ref_window_final(
    input longint line,
    input bit [511:0] data,
    input int poison,
    input longint from,
    input string where
  );

  localparam int CSR_RO = 0;
  localparam int CSR_RW = 1;
  localparam int CSR_WO = 2;
  localparam int CSR_W1C = 3;
  localparam int CSR_LOG = 4;

  // interrupt bits
  localparam int CSR_IRQ_DATA = 0;
  localparam int CSR_IRQ_FATAL = 1;
  localparam int CSR_IRQ_MEM_READ = 2;
  localparam int CSR_IRQ_MEM_WRITE = 3;
  localparam int CSR_IRQ_OVERFLOW = 4;
  localparam int CSR_IRQ_MNT_DONE = 5;
  localparam int CSR_IRQ_FLUSH_DONE = 6;

  // maintenance operations
  localparam int CSR_MNT_CLEAN = 1;
  localparam int CSR_MNT_INVALIDATE = 2;
  localparam int CSR_MNT_CLEAN_INVALIDATE = 3;

  // error log kinds
  localparam int CSR_LOG_DATA = 1;
  localparam int CSR_LOG_FATAL = 3;
  localparam int CSR_LOG_WRITE_RESPONSE = 4;
  localparam int CSR_LOG_READ_RESPONSE = 5;

  // event counters
  localparam int CSR_EVENTS = 15;
  localparam int CSR_EV_READ_HIT = 0;
  localparam int CSR_EV_MISS = 1;
  localparam int CSR_EV_L1_EVICT = 2;
  localparam int CSR_EV_WRITEBACK = 3;
  localparam int CSR_EV_SNOOP = 4;
  localparam int CSR_EV_BACK_INVALIDATE = 5;
  localparam int CSR_EV_PARK = 6;
  localparam int CSR_EV_PREF_ISSUED = 7;
  localparam int CSR_EV_PREF_DROPPED = 8;
  localparam int CSR_EV_TAG_CORRECTED = 9;
  localparam int CSR_EV_TAG_FATAL = 10;
  localparam int CSR_EV_STATE_CORRECTED = 11;
  localparam int CSR_EV_STATE_FATAL = 12;
  localparam int CSR_EV_DATA_CORRECTED = 13;
  localparam int CSR_EV_DATA_UNCORRECTABLE = 14;

  localparam int CSR_WORD_BITS = 39;
  localparam int CSR_DONE_LIMIT = 20_000;

  longint csr_next_tag = 30000;
  int csr_scenario = 0;

  // port monitors

  typedef struct {
    int core;
    logic [41:0] line;
    logic [3:0] opcode;
    logic [1:0] state;
    bit has_data;
    logic [511:0] data;
    logic [1:0] poison;
    longint cycle;
  } csr_grant_t;

  csr_grant_t csr_grants[$];
  logic [255:0] csr_beat0_data[CORES];
  logic csr_beat0_poison[CORES];
  bit csr_in_grant[CORES];

  int csr_ar_lines[logic [41:0]];
  int csr_aw_lines[logic [41:0]];
  longint csr_seen[BANKS][CSR_EVENTS];
  bit csr_read_missed[logic [44:0]];
  longint csr_binv_cycle[logic [41:0]];

  function automatic bit csr_line_requested(input logic [41:0] line);
    return gen_l1[0].u_l1.line_requested(line) || gen_l1[1].u_l1.line_requested(line) ||
        gen_l1[2].u_l1.line_requested(line) || gen_l1[3].u_l1.line_requested(line) ||
        gen_l1[4].u_l1.line_requested(line) || gen_l1[5].u_l1.line_requested(line) ||
        gen_l1[6].u_l1.line_requested(line) || gen_l1[7].u_l1.line_requested(line);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int core = 0; core < CORES; core++) csr_in_grant[core] = 1'b0;
      csr_read_missed.delete();
    end else begin
      // read requests, for the hit count
      for (int core = 0; core < CORES; core++) begin
        logic [3:0] opcode;
        logic [41:0] line;
        if (!(core_req_valid[core] && core_req_ready[core] && core_req_last[core])) continue;
        opcode = core_req_opcode[core*4+:4];
        line = core_req_addr[core*48+6+:42];
        if (opcode == OPC_READ_SHARED || opcode == OPC_READ_UNIQUE || opcode == OPC_READ_UNCACHED)
          csr_read_missed[{3'(core), line}] = 1'b0;
      end

      // memory reads and writes
      for (int bank = 0; bank < BANKS; bank++) begin
        logic [41:0] line;
        if (m_axi_arvalid[bank] && m_axi_arready[bank]) begin
          line = m_axi_araddr[bank*48+6+:42];
          csr_seen[bank][CSR_EV_MISS]++;
          csr_ar_lines[line] = csr_ar_lines.exists(line) ? csr_ar_lines[line] + 1 : 1;
          foreach (csr_read_missed[key]) if (key[41:0] == line) csr_read_missed[key] = 1'b1;
        end
        if (m_axi_awvalid[bank] && m_axi_awready[bank]) begin
          line = m_axi_awaddr[bank*48+6+:42];
          csr_seen[bank][CSR_EV_WRITEBACK]++;
          csr_aw_lines[line] = csr_aw_lines.exists(line) ? csr_aw_lines[line] + 1 : 1;
        end
      end

      // snoops, and back-invalidations as invalidations of a line nobody asked for
      for (int core = 0; core < CORES; core++) begin
        logic [41:0] line;
        if (!(core_snp_valid[core] && core_snp_ready[core])) continue;
        line = core_snp_line[core*42+:42];
        csr_seen[int'(line[1:0])][CSR_EV_SNOOP]++;
        if (!core_snp_opcode[core] && !csr_line_requested(line)) begin
          if (!csr_binv_cycle.exists(line) || cycle_count - csr_binv_cycle[line] > 200)
            csr_seen[int'(line[1:0])][CSR_EV_BACK_INVALIDATE]++;
          csr_binv_cycle[line] = cycle_count;
        end
      end

      // grants
      for (int core = 0; core < CORES; core++) begin
        csr_grant_t grant;
        logic [44:0] key;
        if (!(core_gnt_valid[core] && core_gnt_ready[core])) continue;
        if (core_gnt_has_data[core] && !csr_in_grant[core]) begin
          csr_beat0_data[core] = core_gnt_data[core*256+:256];
          csr_beat0_poison[core] = core_gnt_poison[core];
          csr_in_grant[core] = 1'b1;
          continue;
        end
        grant.core = core;
        grant.line = core_gnt_line[core*42+:42];
        grant.opcode = core_gnt_opcode[core*4+:4];
        grant.state = core_gnt_state[core*2+:2];
        grant.has_data = core_gnt_has_data[core];
        grant.data = '0;
        grant.poison = '0;
        if (core_gnt_has_data[core]) begin
          grant.data = {core_gnt_data[core*256+:256], csr_beat0_data[core]};
          grant.poison = {core_gnt_poison[core], csr_beat0_poison[core]};
        end
        grant.cycle = cycle_count;
        csr_in_grant[core] = 1'b0;
        if (csr_grants.size() > 4096) void'(csr_grants.pop_front());
        csr_grants.push_back(grant);

        if (grant.opcode == OPC_EVICT_CLEAN || grant.opcode == OPC_EVICT_DIRTY)
          csr_seen[int'(grant.line[1:0])][CSR_EV_L1_EVICT]++;
        key = {3'(core), grant.line};
        if (csr_read_missed.exists(key)) begin
          if (!csr_read_missed[key]) csr_seen[int'(grant.line[1:0])][CSR_EV_READ_HIT]++;
          csr_read_missed.delete(key);
        end
      end
    end
  end

  // release of the last reset
  longint csr_release_cycle = 0;
  always @(posedge rst_n) csr_release_cycle = cycle_count;

  // maintenance

  longint csr_mnt_start;

  // maintenance on each directory state

  localparam int CSR_LINE_ABSENT = 0;
  localparam int CSR_LINE_SHARED = 1;
  localparam int CSR_LINE_L1_E = 2;
  localparam int CSR_LINE_L1_M = 3;
  localparam int CSR_LINE_L2_DIRTY = 4;
  localparam int CSR_LINE_BOTH_DIRTY = 5;
  localparam int CSR_LINE_L2_CLEAN = 6;
  localparam int CSR_LINE_KINDS = 7;

  // flush-all

  localparam longint CSR_FLUSH_TAG = 40000;

  // patrol scrub

  typedef struct {
    logic [47:0] addr;
    int kind;
    int bank;
    int set;
    int way;
    int beat;
    int word;
    logic [63:0] good;
    bit done;
  } csr_scrub_site_t;

  localparam int CSR_SITE_DATA = 0;
  localparam int CSR_SITE_DATA_DOUBLE = 1;
  localparam int CSR_SITE_TAG = 2;
  localparam int CSR_SITE_STATE = 3;

  csr_scrub_site_t csr_scrub_sites[$];

  // allocating core of each line, checked at the next idle point
  int csr_part_owner_core[logic [41:0]];
  logic [15:0] csr_part_masks[4];

  class csr_tests;

    static function automatic void csr_monitor_clear();
      for (int bank = 0; bank < BANKS; bank++)
        for (int index = 0; index < CSR_EVENTS; index++) csr_seen[bank][index] = 0;
      csr_read_missed.delete();
      csr_binv_cycle.delete();
    endfunction

    static function automatic bit csr_find_grant(input int core, input logic [41:0] line,
                                                 input longint since, output csr_grant_t grant);
      for (int i = csr_grants.size() - 1; i >= 0; i--)
      if (csr_grants[i].core == core && csr_grants[i].line == line && csr_grants[i].cycle >= since)
      begin
        grant = csr_grants[i];
        return 1'b1;
      end
      return 1'b0;
    endfunction

    static function automatic int csr_writes_of(input logic [41:0] line);
      return csr_aw_lines.exists(line) ? csr_aw_lines[line] : 0;
    endfunction

    // idle ports right after a push do not mean the request was served, so the grant is awaited
    static task automatic csr_wait_grant(input int core, input logic [41:0] line,
                                         input longint since);
      csr_grant_t grant;
      bit found;
      found = csr_find_grant(core, line, since, grant);
      for (int count = 0; count < CSR_DONE_LIMIT && !found; count++) begin
        @(posedge clk);
        found = csr_find_grant(core, line, since, grant);
      end
      wait_idle(20);
    endtask

    static function automatic int csr_reads_of(input logic [41:0] line);
      return csr_ar_lines.exists(line) ? csr_ar_lines[line] : 0;
    endfunction

    // register access through the header's offsets

    static function automatic void csr_fail(input logic [47:0] addr, input string text);
      yl2_ref_fail(-1, longint'(addr), text);
    endfunction

    static function automatic int csr_off(input string name);
      int offset;
      offset = yl2_csr_offset(name);
      if (offset < 0) begin
        csr_fail(0, $sformatf("register header gives no offset for %s", name));
        return 32'hFFC;
      end
      return offset;
    endfunction

    // every access through this task starts after the initialization walk, which takes SETS
    // cycles after the synchronized release, so it must complete without wait cycles
    static task automatic csr_access(input bit write, input int offset, input logic [31:0] data,
                                     input logic [3:0] strb, output logic [31:0] rdata,
                                     output bit error);
      while (!rst_n || cycle_count < csr_release_cycle + longint'(SETS) + 16) @(posedge clk);
      apb_access(write, 12'(offset), data, strb, 3'(offset >> 4), rdata, error);
      if (u_apb.last_timeout) begin
        csr_fail(0, $sformatf("APB %s at %03h not completed in %0d cycles", write ? "write" : "read",
                              offset, u_apb.timeout_cycles));
        error = 1'b1;
      end else if (u_apb.last_wait != 0) begin
        csr_fail(0, $sformatf("APB %s at %03h took %0d wait cycles, expected none",
                              write ? "write" : "read", offset, u_apb.last_wait));
      end
    endtask

    static task automatic csr_read(input string name, output logic [31:0] value);
      bit error;
      csr_access(1'b0, csr_off(name), '0, '0, value, error);
      if (error) csr_fail(0, $sformatf("read of %s completed with pslverr", name));
    endtask

    static task automatic csr_write(input string name, input logic [31:0] value);
      logic [31:0] unused;
      bit error;
      csr_access(1'b1, csr_off(name), value, 4'hF, unused, error);
      if (error) csr_fail(0, $sformatf("write of %h to %s completed with pslverr", value, name));
    endtask

    // a write that the block must refuse
    static task automatic csr_write_refused(input string name, input logic [31:0] value,
                                            input string why);
      logic [31:0] unused;
      bit error;
      csr_access(1'b1, csr_off(name), value, 4'hF, unused, error);
      if (!error) csr_fail(0, $sformatf("write of %h to %s (%s) completed without pslverr", value,
                                        name, why));
    endtask

    static task automatic csr_expect(input string name, input logic [31:0] expected,
                                     input logic [31:0] mask, input string what);
      logic [31:0] value;
      csr_read(name, value);
      if ((value & mask) != (expected & mask))
        csr_fail(0, $sformatf("%s: %s reads %h, expected %h under mask %h", what, name, value,
                              expected, mask));
    endtask

    static task automatic csr_counter(input int bank, input int event_index, output longint value);
      logic [31:0] low;
      logic [31:0] high;
      bit error;
      csr_access(1'b0, yl2_csr_counter_offset(bank, event_index, 0), '0, '0, low, error);
      if (error) csr_fail(0, $sformatf("read of CNT_LO bank %0d event %0d with pslverr", bank,
                                       event_index));
      csr_access(1'b0, yl2_csr_counter_offset(bank, event_index, 1), '0, '0, high, error);
      if (error) csr_fail(0, $sformatf("read of CNT_HI bank %0d event %0d with pslverr", bank,
                                       event_index));
      if (high[31:16] != '0)
        csr_fail(0, $sformatf("CNT_HI bank %0d event %0d reads %h, bits 31:16 set", bank,
                              event_index, high));
      value = longint'({16'(high), low});
    endtask

    static task automatic csr_clear_counters();
      csr_write("COUNTER_CLEAR", 32'h1);
      csr_monitor_clear();
    endtask

    static task automatic csr_expect_counter(input int bank, input int event_index,
                                             input longint expected, input string what);
      longint value;
      csr_counter(bank, event_index, value);
      if (value != expected)
        csr_fail(0, $sformatf("%s: counter %0d of bank %0d is %0d, expected %0d", what,
                              event_index, bank, value, expected));
    endtask

    static task automatic csr_wait_status(input int bit_index, input int limit, output bit seen);
      logic [31:0] value;
      longint start;
      start = cycle_count;
      seen  = 1'b0;
      while (cycle_count - start < longint'(limit)) begin
        csr_read("IRQ_STATUS", value);
        if (value[bit_index]) begin
          seen = 1'b1;
          return;
        end
        run_cycles(8);
      end
    endtask

    static task automatic csr_clear_status(input logic [31:0] bits);
      logic [31:0] value;
      csr_write("IRQ_STATUS", bits);
      csr_read("IRQ_STATUS", value);
      if ((value & bits) != '0)
        csr_fail(0, $sformatf("IRQ_STATUS %h after writing ones to clear %h", value, bits));
    endtask

    // irq must follow the enabled status bits
    static task automatic csr_check_irq(input string what);
      logic [31:0] status;
      logic [31:0] enable;
      csr_read("IRQ_STATUS", status);
      csr_read("IRQ_ENABLE", enable);
      @(negedge clk);
      if (irq != ((status & enable & 32'h7F) != 0))
        csr_fail(0, $sformatf("%s: irq %0d with IRQ_STATUS %h and IRQ_ENABLE %h", what, irq, status,
                              enable));
    endtask

    // maintenance

    static task automatic csr_mnt_start_address(input int operation, input logic [47:0] addr,
                                                output bit error);
      logic [31:0] unused;
      csr_write("MNT_ADDR_LO", {addr[31:6], 6'd0});
      csr_write("MNT_ADDR_HI", {16'd0, addr[47:32]});
      csr_mnt_start = cycle_count;
      csr_access(1'b1, csr_off("MNT_CMD"), 32'(operation), 4'hF, unused, error);
    endtask

    static task automatic csr_mnt_start_setway(input int operation, input int bank, input int set,
                                               input int way, output bit error);
      logic [31:0] unused;
      csr_write("MNT_SETWAY", 32'(bank) | (32'(set) << 4) | (32'(way) << 16));
      csr_mnt_start = cycle_count;
      csr_access(1'b1, csr_off("MNT_CMD"), 32'(operation) | 32'h10, 4'hF, unused, error);
    endtask

    static task automatic csr_mnt_finish(input string what);
      bit seen;
      logic [31:0] status;
      csr_wait_status(CSR_IRQ_MNT_DONE, CSR_DONE_LIMIT, seen);
      if (!seen) begin
        csr_fail(0, $sformatf("%s: maintenance not done after %0d cycles", what, CSR_DONE_LIMIT));
        return;
      end
      csr_read("STATUS", status);
      if (status[1]) csr_fail(0, $sformatf("%s: STATUS %h busy after the done bit", what, status));
      csr_check_irq(what);
      csr_clear_status(32'h1 << CSR_IRQ_MNT_DONE);
    endtask

    static task automatic csr_mnt_address(input int operation, input logic [47:0] addr,
                                          input string what);
      bit error;
      csr_mnt_start_address(operation, addr, error);
      if (error) csr_fail(addr, $sformatf("%s: MNT_CMD refused while idle", what));
      else csr_mnt_finish(what);
    endtask

    static task automatic csr_mnt_setway(input int operation, input int bank, input int set,
                                         input int way, input string what);
      bit error;
      csr_mnt_start_setway(operation, bank, set, way, error);
      if (error) csr_fail(0, $sformatf("%s: MNT_CMD by set and way refused while idle", what));
      else csr_mnt_finish(what);
    endtask

    // addresses and back door

    static function automatic logic [47:0] csr_address(input int bank, input int set);
      csr_next_tag += 8;
      return address(bank, set % SETS, csr_next_tag, 0);
    endfunction

    static function automatic int csr_bank(input logic [47:0] addr);
      return int'(addr[7:6]);
    endfunction

    static function automatic int csr_set(input logic [47:0] addr);
      return int'((addr >> 8) & 48'(SETS - 1));
    endfunction

    static function automatic bit csr_way_valid(input int bank, input int set, input int way);
      logic [63:0] word;
      word = 64'(tag_row(bank, set) >> (way * tag_word_bits));
      return word[TAG_BITS];
    endfunction

    static function automatic int csr_free_way(input int bank, input int set);
      for (int way = 0; way < 16; way++) if (!csr_way_valid(bank, set, way)) return way;
      return -1;
    endfunction

    static function automatic void csr_line_dir(input logic [47:0] addr, output bit found,
                                                output int way, output logic [DIR_BITS-1:0] dir);
      found = dir_lookup(addr[47:6], way, dir);
    endfunction

    static function automatic logic [63:0] csr_tag_word(input int bank, input int set,
                                                        input int way);
      return 64'(tag_row(bank, set) >> (way * tag_word_bits)) & ((64'd1 << tag_word_bits) - 1);
    endfunction

    static function automatic logic [63:0] csr_state_word(input int bank, input int set,
                                                          input int way);
      return 64'(state_row(bank, set) >> (way * state_word_bits)) & ((64'd1 << state_word_bits) - 1);
    endfunction

    static function automatic void csr_flip_tag(input int bank, input int set, input int index);
      case (bank)
        0:
        u_top.gen_bank[0].u_bank.u_dir.u_tag_ram.mem[set][index] =
            ~u_top.gen_bank[0].u_bank.u_dir.u_tag_ram.mem[set][index];
        1:
        u_top.gen_bank[1].u_bank.u_dir.u_tag_ram.mem[set][index] =
            ~u_top.gen_bank[1].u_bank.u_dir.u_tag_ram.mem[set][index];
        2:
        u_top.gen_bank[2].u_bank.u_dir.u_tag_ram.mem[set][index] =
            ~u_top.gen_bank[2].u_bank.u_dir.u_tag_ram.mem[set][index];
        default:
        u_top.gen_bank[3].u_bank.u_dir.u_tag_ram.mem[set][index] =
            ~u_top.gen_bank[3].u_bank.u_dir.u_tag_ram.mem[set][index];
      endcase
    endfunction

    static function automatic void csr_flip_state(input int bank, input int set, input int index);
      case (bank)
        0:
        u_top.gen_bank[0].u_bank.u_dir.u_state_ram.mem[set][index] =
            ~u_top.gen_bank[0].u_bank.u_dir.u_state_ram.mem[set][index];
        1:
        u_top.gen_bank[1].u_bank.u_dir.u_state_ram.mem[set][index] =
            ~u_top.gen_bank[1].u_bank.u_dir.u_state_ram.mem[set][index];
        2:
        u_top.gen_bank[2].u_bank.u_dir.u_state_ram.mem[set][index] =
            ~u_top.gen_bank[2].u_bank.u_dir.u_state_ram.mem[set][index];
        default:
        u_top.gen_bank[3].u_bank.u_dir.u_state_ram.mem[set][index] =
            ~u_top.gen_bank[3].u_bank.u_dir.u_state_ram.mem[set][index];
      endcase
    endfunction

    `define CSR_DATA_FLIP(b, k) \
        (b * 4 + k): \
          u_top.gen_bank[b].u_bank.u_data.gen_sub[k].u_ram.mem[row][index] = \
              ~u_top.gen_bank[b].u_bank.u_data.gen_sub[k].u_ram.mem[row][index];

    static function automatic void csr_flip_data_bit(input int bank, input int sub, input int row,
                                                     input int index);
      case (bank * 4 + sub)
        `CSR_DATA_FLIP(0, 0)
        `CSR_DATA_FLIP(0, 1)
        `CSR_DATA_FLIP(0, 2)
        `CSR_DATA_FLIP(0, 3)
        `CSR_DATA_FLIP(1, 0)
        `CSR_DATA_FLIP(1, 1)
        `CSR_DATA_FLIP(1, 2)
        `CSR_DATA_FLIP(1, 3)
        `CSR_DATA_FLIP(2, 0)
        `CSR_DATA_FLIP(2, 1)
        `CSR_DATA_FLIP(2, 2)
        `CSR_DATA_FLIP(2, 3)
        `CSR_DATA_FLIP(3, 0)
        `CSR_DATA_FLIP(3, 1)
        `CSR_DATA_FLIP(3, 2)
        `CSR_DATA_FLIP(3, 3)
        default: ;
      endcase
    endfunction

    `undef CSR_DATA_FLIP

    // data word of a present line: bank, sub-bank and row of one beat
    static function automatic bit csr_data_place(input logic [47:0] addr, input int beat,
                                                 output int sub, output int row, output int way);
      logic [DIR_BITS-1:0] dir;
      if (!dir_lookup(addr[47:6], way, dir)) begin
        csr_fail(addr, "line to corrupt is not in the L2");
        return 1'b0;
      end
      sub = csr_set(addr) & 3;
      row = ((csr_set(addr) >> 2) << 5) | (way << 1) | beat;
      return 1'b1;
    endfunction

    static function automatic logic [CSR_WORD_BITS-1:0] csr_data_word(
        input logic [47:0] addr, input int beat, input int word);
      int sub;
      int row;
      int way;
      logic [511:0] value;
      if (!csr_data_place(addr, beat, sub, row, way)) return '0;
      value = data_row(csr_bank(addr), sub, row);
      return value[CSR_WORD_BITS*word+:CSR_WORD_BITS];
    endfunction

    static function automatic void csr_flip_data(input logic [47:0] addr, input int beat,
                                                 input int word, input int bit_index);
      int sub;
      int row;
      int way;
      if (csr_data_place(addr, beat, sub, row, way))
        csr_flip_data_bit(csr_bank(addr), sub, row, CSR_WORD_BITS * word + bit_index);
    endfunction

    static function automatic void csr_memory_knob_errors(input int bank, input int pct);
      case (bank)
        0: gen_mem[0].u_mem.err_pct = pct;
        1: gen_mem[1].u_mem.err_pct = pct;
        2: gen_mem[2].u_mem.err_pct = pct;
        default: gen_mem[3].u_mem.err_pct = pct;
      endcase
    endfunction

    static function automatic int csr_valid_lines(output int dirty);
      int count;
      count = 0;
      dirty = 0;
      for (int bank = 0; bank < BANKS; bank++)
        for (int set = 0; set < SETS; set++) begin
          logic [2047:0] tags;
          logic [2047:0] states;
          tags = tag_row(bank, set);
          states = state_row(bank, set);
          for (int way = 0; way < 16; way++) begin
            logic [63:0] tag_word;
            logic [63:0] state_word;
            tag_word = 64'(tags >> (way * tag_word_bits));
            state_word = 64'(states >> (way * state_word_bits));
            if (tag_word[TAG_BITS]) begin
              count++;
              if (state_word[2]) dirty++;
            end
          end
        end
      return count;
    endfunction

    static function automatic void csr_expect_l1(input logic [47:0] addr, input logic [7:0] holders,
                                                 input int state, input string what);
      for (int core = 0; core < CORES; core++) begin
        int expected;
        int seen;
        expected = holders[core] ? state : ST_I;
        seen = yl2_ref_l1_state(core, longint'(addr[47:6]));
        if (seen != expected)
          yl2_ref_fail(core, longint'(addr), $sformatf("%s: L1 state %0d, expected %0d", what, seen,
                                                       expected));
      end
    endfunction

    static function automatic void csr_expect_absent(input logic [47:0] addr, input string what);
      int way;
      logic [DIR_BITS-1:0] dir;
      if (dir_lookup(addr[47:6], way, dir))
        csr_fail(addr, $sformatf("%s: line still present in way %0d (dir %h)", what, way, dir));
    endfunction

    // memory against the latest value of the reference
    static function automatic void csr_expect_memory_latest(input logic [47:0] addr,
                                                            input string what);
      logic [511:0] data;
      logic [1:0] poison;
      memory_line(addr[47:6], data, poison);
      yl2_ref_final(longint'(addr[47:6]), data, int'(poison), 1, what);
    endfunction

    // registers

    static task automatic csr_check_all_reset(input string what);
      for (int index = 0; index < yl2_csr_count(); index++) begin
        int access;
        string name;
        logic [31:0] expected;
        access = yl2_csr_access_at(index);
        name = yl2_csr_name_at(index);
        if (access == CSR_WO) continue;
        expected = 32'(yl2_csr_reset_at(index, SET_BITS, PREF_EN, PART_EN, AMO_EN, IOP_EN));
        csr_expect(name, expected, 32'hFFFF_FFFF, what);
      end
    endtask

    static task automatic test_csr_regs();
      int mismatches;
      logic [31:0] value;
      logic [31:0] unused;
      bit error;

      mismatches = yl2_csr_header_check();
      if (mismatches != 0)
        csr_fail(0, $sformatf("register header disagrees with the register map in %0d places",
                              mismatches));

      // reset values, counters included
      csr_check_all_reset("after the walk");
      for (int bank = 0; bank < BANKS; bank++)
        for (int index = 0; index < CSR_EVENTS; index++) begin
          longint count;
          csr_counter(bank, index, count);
          if (count != 0)
            csr_fail(0, $sformatf("counter %0d of bank %0d is %0d before any traffic", index, bank,
                                  count));
        end
      @(negedge clk);
      if (irq) csr_fail(0, "irq high after reset");

      // every word offset: mapped ones answer, the others fail and read zero
      for (int offset = 0; offset < 4096; offset += 4) begin
        csr_access(1'b0, offset, '0, '0, value, error);
        if (yl2_csr_mapped(offset) != 0 && error)
          csr_fail(0, $sformatf("read of mapped offset %03h completed with pslverr", offset));
        if (yl2_csr_mapped(offset) == 0 && (!error || value != 0))
          csr_fail(0, $sformatf("read of unmapped offset %03h: pslverr %0d data %h", offset, error,
                                value));
      end
      for (int offset = 0; offset < 4096; offset += 4) begin
        if (yl2_csr_mapped(offset) != 0) continue;
        csr_access(1'b1, offset, 32'hFFFF_FFFF, 4'hF, unused, error);
        if (!error) csr_fail(0, $sformatf("write to unmapped offset %03h without pslverr", offset));
      end

      // read-only registers refuse writes and keep their value
      for (int index = 0; index < yl2_csr_count(); index++) begin
        string name;
        if (yl2_csr_access_at(index) != CSR_RO) continue;
        name = yl2_csr_name_at(index);
        csr_write_refused(name, 32'hFFFF_FFFF, "read-only");
        csr_write_refused(name, 32'h0, "read-only");
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        csr_access(1'b1, yl2_csr_counter_offset(bank, CSR_EV_PARK, 0), 32'h1234, 4'hF, unused, error);
        if (!error) csr_fail(0, $sformatf("write to CNT_LO of bank %0d without pslverr", bank));
        csr_access(1'b1, yl2_csr_counter_offset(bank, CSR_EV_PARK, 1), 32'h1234, 4'hF, unused, error);
        if (!error) csr_fail(0, $sformatf("write to CNT_HI of bank %0d without pslverr", bank));
      end
      csr_check_all_reset("after refused writes");

      // read and write, with the byte strobes
      for (int index = 0; index < yl2_csr_count(); index++) begin
        string name;
        logic [31:0] writable;
        logic [31:0] reset_value;
        logic [31:0] pattern;
        logic [31:0] expected;
        if (yl2_csr_access_at(index) != CSR_RW) continue;
        name = yl2_csr_name_at(index);
        writable = 32'(yl2_csr_writable_at(index, PREF_EN, PART_EN));
        reset_value = 32'(yl2_csr_reset_at(index, SET_BITS, PREF_EN, PART_EN, AMO_EN, IOP_EN));
        for (int round = 0; round < 4; round++) begin
          case (round)
            0: pattern = 32'hFFFF_FFFF;
            1: pattern = 32'h0;
            2: pattern = 32'hA5C3_5A3C;
            default: pattern = $urandom;
          endcase
          csr_write(name, pattern);
          expected = (pattern & writable) | (reset_value & ~writable);
          csr_expect(name, expected, 32'hFFFF_FFFF, "read after write");
        end
        for (int strobe = 1; strobe < 16; strobe++) begin
          logic [31:0] old_data;
          logic [31:0] lanes;
          csr_write(name, 32'h0);
          csr_read(name, old_data);
          pattern = $urandom | 32'h0101_0101;
          csr_access(1'b1, csr_off(name), pattern, 4'(strobe), unused, error);
          if (error) csr_fail(0, $sformatf("strobed write to %s with pslverr", name));
          lanes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
          expected = (old_data & ~(lanes & writable)) | (pattern & lanes & writable);
          csr_expect(name, expected, 32'hFFFF_FFFF, $sformatf("write with pstrb %b", 4'(strobe)));
        end
        csr_write(name, reset_value);
      end

      // write-only commands with no operation start nothing
      csr_write("MNT_CMD", 32'h0);
      csr_write("FLUSH_CMD", 32'h0);
      csr_write("COUNTER_CLEAR", 32'h0);
      csr_expect("STATUS", 32'h1, 32'h7, "after zero commands");
      csr_expect("IRQ_STATUS", 32'h0, 32'hFFFF_FFFF, "after zero commands");

      // write one to clear, and irq against the enable
      csr_write("MNT_ADDR_LO", 32'h0);
      csr_write("MNT_ADDR_HI", 32'h0);
      csr_write("IRQ_ENABLE", 32'h0);
      csr_write("MNT_CMD", 32'(CSR_MNT_CLEAN));
      begin
        bit seen;
        csr_wait_status(CSR_IRQ_MNT_DONE, CSR_DONE_LIMIT, seen);
        if (!seen) csr_fail(0, "clean of an absent line never sets the done bit");
      end
      csr_check_irq("done bit set, interrupt disabled");
      csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_MNT_DONE);
      csr_check_irq("done bit set, interrupt enabled");
      csr_write("IRQ_STATUS", ~(32'h1 << CSR_IRQ_MNT_DONE));
      csr_expect("IRQ_STATUS", 32'h1 << CSR_IRQ_MNT_DONE, 32'h7F, "after writing zero to the done bit");
      csr_check_irq("after writing zero to the done bit");
      csr_clear_status(32'h1 << CSR_IRQ_MNT_DONE);
      csr_check_irq("after clearing the done bit");
      csr_write("IRQ_ENABLE", 32'h0);
      csr_write("ERR_LOG", 32'h1);
      csr_expect("ERR_LOG", 32'h0, 32'hFFFF_FFFF, "log cleared while empty");

      // counter clear and the LO/HI pairing
      push(0, CMD_LOAD, csr_address(0, 3));
      push(1, CMD_LOAD, csr_address(1, 3));
      wait_idle(20);
      begin
        longint count;
        csr_counter(0, CSR_EV_MISS, count);
        if (count == 0) csr_fail(0, "miss counter of bank 0 still zero after a miss");
      end
      csr_clear_counters();
      for (int bank = 0; bank < BANKS; bank++)
        for (int index = 0; index < CSR_EVENTS; index++) csr_expect_counter(bank, index, 0, "after clear");
      if (u_apb.faults != 0) csr_fail(0, $sformatf("%0d APB protocol faults", u_apb.faults));
    endtask

    // accesses held through reset and the walk, and one in the first cycle after it
    static task automatic test_csr_init();
      logic [31:0] value;
      logic [31:0] held_value;
      bit held_error;
      longint held_done;
      longint release_cycle;

      csr_write("SCRUB_INTERVAL", 32'h1234);
      csr_write("IRQ_ENABLE", 32'h7F);
      csr_write("WAY_MASK2", 32'h00FF);
      csr_write("PREF_CTRL", 32'h0);

      reset_assert();
      run_cycles(4);
      reset_models();
      for (int core = 0; core < CORES; core++)
        push(core, CMD_LOAD, address(core % BANKS, core * 5 % SETS, 950 + longint'(core), 0));
      held_done = -1;
      fork
        begin
          apb_access(1'b0, 12'(csr_off("IDENT")), '0, '0, 3'b000, held_value, held_error);
          held_done = cycle_count;
        end
        begin
          run_cycles(6);
          release_cycle = cycle_count + 1;
          reset_release();
        end
      join
      if (u_apb.last_timeout || held_done < 0) csr_fail(0, "access held from reset never completed");
      else begin
        $display("CSR held access done %0d cycles after the release, first core ready %0d",
                 held_done - release_cycle, reset_ready_cycle - release_cycle);
        if (held_done - release_cycle < longint'(SETS))
          csr_fail(0, $sformatf("APB access completed %0d cycles after the release, before a walk of %0d sets",
                                held_done - release_cycle, SETS));
        if (held_error || held_value != 32'h594C_3201)
          csr_fail(0, $sformatf("held read of IDENT: pslverr %0d data %h", held_error, held_value));
      end

      // next access at once, then the registers are back at reset
      csr_read("STATUS", value);
      if (value[0] != 1'b1 || value[2:1] != 2'b00)
        csr_fail(0, $sformatf("STATUS %h in the first access after the walk", value));
      csr_check_all_reset("after a reset");
      @(negedge clk);
      if (irq) csr_fail(0, "irq high after reset with nothing pending");
      if (u_apb.faults != 0) csr_fail(0, $sformatf("%0d APB protocol faults", u_apb.faults));

      // a write held through the walk takes effect
      reset_assert();
      run_cycles(3);
      reset_models();
      for (int core = 0; core < CORES; core++)
        push(core, CMD_LOAD, address(core % BANKS, core * 7 % SETS, 960 + longint'(core), 0));
      fork
        begin
          logic [31:0] unused;
          apb_access(1'b1, 12'(csr_off("SCRUB_INTERVAL")), 32'h0000_4321, 4'hF, 3'b000, unused,
                       held_error);
        end
        begin
          run_cycles(2);
          reset_release();
        end
      join
      if (held_error) csr_fail(0, "write held through the walk completed with pslverr");
      csr_expect("SCRUB_INTERVAL", 32'h4321, 32'hFFFF_FFFF, "write held through the walk");
      csr_write("SCRUB_INTERVAL", 32'h10000);
      wait_idle(20);
    endtask

    // maintenance on each directory state

    static function automatic string csr_mnt_kind_name(input int kind);
      case (kind)
        CSR_LINE_ABSENT: return "absent";
        CSR_LINE_SHARED: return "shared by cores 1 and 2";
        CSR_LINE_L1_E: return "exclusive in core 1";
        CSR_LINE_L1_M: return "modified in core 1";
        CSR_LINE_L2_DIRTY: return "dirty in the L2 only";
        CSR_LINE_BOTH_DIRTY: return "dirty in the L2 and modified in core 2";
        default: return "clean in the L2 only";
      endcase
    endfunction

    static function automatic string csr_mnt_op_name(input int operation);
      case (operation)
        CSR_MNT_CLEAN: return "clean";
        CSR_MNT_INVALIDATE: return "invalidate";
        default: return "clean and invalidate";
      endcase
    endfunction

    static task automatic csr_mnt_setup(input logic [47:0] addr, input int kind);
      case (kind)
        CSR_LINE_SHARED: begin
          push(1, CMD_LOAD, addr);
          wait_idle(8);
          push(2, CMD_LOAD, addr);
        end
        CSR_LINE_L1_E: push(1, CMD_LOAD, addr);
        CSR_LINE_L1_M: push(1, CMD_STORE, {addr[47:6], 3'd2, 3'd0});
        CSR_LINE_L2_DIRTY: begin
          push(1, CMD_STORE, {addr[47:6], 3'd5, 3'd0});
          push(1, CMD_EVICT, addr);
        end
        CSR_LINE_BOTH_DIRTY: begin
          push(1, CMD_STORE, {addr[47:6], 3'd1, 3'd0});
          push(1, CMD_EVICT, addr);
          wait_idle(8);
          push(2, CMD_STORE, {addr[47:6], 3'd6, 3'd0});
        end
        CSR_LINE_L2_CLEAN: begin
          push(1, CMD_LOAD, addr);
          push(1, CMD_EVICT, addr);
        end
        default: ;
      endcase
      wait_idle(20);
    endtask

    static task automatic csr_mnt_case(input int operation, input bit by_setway, input int kind,
                                       input bit hold_response);
      logic [47:0] addr;
      logic [511:0] old_data;
      logic [1:0] old_poison;
      logic [7:0] holders;
      bit dirty_anywhere;
      bit found;
      int way;
      int writes;
      logic [DIR_BITS-1:0] dir;
      string what;

      addr = csr_address(csr_scenario % BANKS, (csr_scenario * 7 + 5) % SETS);
      csr_scenario++;
      what = $sformatf("%s by %s of a line %s", csr_mnt_op_name(operation),
                       by_setway ? "set and way" : "address", csr_mnt_kind_name(kind));
      csr_mnt_setup(addr, kind);

      holders = '0;
      for (int core = 0; core < CORES; core++)
        if (yl2_ref_l1_state(core, longint'(addr[47:6])) != ST_I) holders[core] = 1'b1;
      csr_line_dir(addr, found, way, dir);
      if (kind != CSR_LINE_ABSENT && !found) begin
        csr_fail(addr, $sformatf("%s: line not present after its set-up", what));
        return;
      end
      dirty_anywhere = (found && dir[2]) || kind == CSR_LINE_L1_M || kind == CSR_LINE_BOTH_DIRTY;
      memory_line(addr[47:6], old_data, old_poison);
      writes = csr_writes_of(addr[47:6]);

      if (hold_response) memory_hold_b(csr_bank(addr), 1'b1);
      if (!by_setway) begin
        bit error;
        csr_mnt_start_address(operation, addr, error);
        if (error) csr_fail(addr, {what, ": MNT_CMD refused while idle"});
      end else begin
        bit error;
        int target_way;
        target_way = found ? way : csr_free_way(csr_bank(addr), csr_set(addr));
        if (target_way < 0) target_way = 0;
        csr_mnt_start_setway(operation, csr_bank(addr), csr_set(addr), target_way, error);
        if (error) csr_fail(addr, {what, ": MNT_CMD refused while idle"});
      end

      // the done bit waits for the write response
      if (hold_response) begin
        logic [31:0] status;
        run_cycles(300);
        csr_read("IRQ_STATUS", status);
        if (status[CSR_IRQ_MNT_DONE])
          csr_fail(addr, {what, ": done before the memory answered the write"});
        csr_read("STATUS", status);
        if (!status[1]) csr_fail(addr, {what, ": STATUS not busy while the write is unanswered"});
        csr_write_refused("MNT_CMD", 32'(CSR_MNT_CLEAN), "maintenance busy");
        csr_write_refused("FLUSH_CMD", 32'h1, "maintenance busy");
        memory_hold_b(csr_bank(addr), 1'b0);
      end
      csr_mnt_finish(what);
      wait_idle(20);

      if (operation == CSR_MNT_CLEAN) begin
        logic [7:0] sharers;
        sharers = holders;
        csr_expect_l1(addr, holders, ST_S, what);
        if (kind != CSR_LINE_ABSENT) check_dir(addr, sharers, -1, 0, what);
        else csr_expect_absent(addr, what);
        csr_expect_memory_latest(addr, {what, ", memory"});
      end else begin
        csr_expect_l1(addr, 8'h00, ST_I, what);
        csr_expect_absent(addr, what);
      end
      if (operation == CSR_MNT_CLEAN_INVALIDATE) csr_expect_memory_latest(addr, {what, ", memory"});

      if (operation == CSR_MNT_INVALIDATE) begin
        logic [511:0] after;
        logic [1:0] after_poison;
        csr_grant_t grant;
        longint start;
        memory_line(addr[47:6], after, after_poison);
        if (after != old_data || after_poison != old_poison)
          csr_fail(addr, {what, ": memory changed by an invalidate"});
        yl2_ref_set_line(longint'(addr[47:6]), old_data, int'(old_poison));
        start = cycle_count;
        push(7, CMD_READ_UNCACHED, addr);
        wait_idle(20);
        if (!csr_find_grant(7, addr[47:6], start, grant))
          csr_fail(addr, {what, ": no grant for the read after the invalidate"});
        else if (grant.data != old_data)
          csr_fail(addr, {what, ": read after the invalidate does not return memory's old value"});
      end

      // one write exactly when something was dirty and the operation cleans
      begin
        int expected;
        expected = (operation != CSR_MNT_INVALIDATE && dirty_anywhere) ? 1 : 0;
        if (csr_writes_of(addr[47:6]) - writes != expected)
          csr_fail(addr, $sformatf("%s: %0d memory writes, expected %0d", what,
                                   csr_writes_of(addr[47:6]) - writes, expected));
      end
      check_inclusion(what);
    endtask

    static task automatic test_maint_idle();
      csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_MNT_DONE);
      for (int operation = CSR_MNT_CLEAN; operation <= CSR_MNT_CLEAN_INVALIDATE; operation++)
        for (int by_setway = 0; by_setway < 2; by_setway++)
          for (int kind = 0; kind < CSR_LINE_KINDS; kind++)
            csr_mnt_case(operation, 1'(by_setway), kind, 1'b0);

      // done and busy against an unanswered write
      csr_mnt_case(CSR_MNT_CLEAN, 1'b0, CSR_LINE_L2_DIRTY, 1'b1);
      csr_mnt_case(CSR_MNT_CLEAN_INVALIDATE, 1'b1, CSR_LINE_L1_M, 1'b1);

      // a way that holds no line
      begin
        bit error;
        csr_mnt_start_setway(CSR_MNT_CLEAN_INVALIDATE, 3, SETS - 1, 15, error);
        if (error) csr_fail(0, "MNT_CMD refused while idle");
        csr_mnt_finish("clean and invalidate of an unused way");
      end
      csr_write("IRQ_ENABLE", 32'h0);
    endtask

    // maintenance under traffic

    static task automatic csr_mnt_traffic_setup(input int lines);
      random_pool(lines, 0);
      for (int core = 0; core < CORES; core++) begin
        issue_pct[core] = 70;
        snoop_ready_pct[core] = 80;
        grant_ready_pct[core] = 80;
        ack_delay_max[core] = 4;
        capacity[core] = 40;
      end
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 20 + 10 * bank, 85, 1'b1, 1'b0);
      random_all(1'b1);
    endtask

    static task automatic csr_mnt_wait_state(input int core, input logic [47:0] addr,
                                             input int state, input int limit, output bit reached);
      reached = 1'b0;
      for (int count = 0; count < limit; count++) begin
        if (yl2_ref_l1_state(core, longint'(addr[47:6])) == state &&
            !csr_core_pending(core, addr[47:6])) begin
          reached = 1'b1;
          return;
        end
        @(posedge clk);
      end
    endtask

    static function automatic bit csr_core_pending(input int core, input logic [41:0] line);
      case (core)
        0: return gen_l1[0].u_l1.line_requested(line);
        1: return gen_l1[1].u_l1.line_requested(line);
        2: return gen_l1[2].u_l1.line_requested(line);
        3: return gen_l1[3].u_l1.line_requested(line);
        4: return gen_l1[4].u_l1.line_requested(line);
        5: return gen_l1[5].u_l1.line_requested(line);
        6: return gen_l1[6].u_l1.line_requested(line);
        default: return gen_l1[7].u_l1.line_requested(line);
      endcase
    endfunction

    static task automatic test_maint_traffic();
      int operations;
      int invalidates;
      int missed;
      if (!$value$plusargs("operations=%d", operations)) operations = 60;
      csr_mnt_traffic_setup(192);
      run_cycles(2000);

      invalidates = 0;
      missed = 0;
      for (int index = 0; index < operations; index++) begin
        int choice;
        choice = int'($urandom_range(5));
        case (choice)
          0, 1: begin
            // clean or clean and invalidate of a line in use
            logic [47:0] addr;
            int operation;
            addr = {pool[$urandom_range(pool.size() - 1)], 6'd0};
            operation = choice == 0 ? CSR_MNT_CLEAN : CSR_MNT_CLEAN_INVALIDATE;
            csr_mnt_address(operation, addr, $sformatf("%s under traffic", csr_mnt_op_name(operation)));
            yl2_ref_window_final(longint'(addr[47:6]), csr_memory_data(addr), csr_memory_poison(addr),
                                 csr_mnt_start, $sformatf("memory after a %s under traffic",
                                                          csr_mnt_op_name(operation)));
          end
          2, 3: begin
            // by set and way on a random way of a random set
            int bank;
            int set;
            int operation;
            bank = int'($urandom_range(BANKS - 1));
            set = int'($urandom_range(SETS - 1));
            operation = choice == 2 ? CSR_MNT_CLEAN : CSR_MNT_CLEAN_INVALIDATE;
            csr_mnt_setway(operation, bank, set, int'($urandom_range(15)), "by set and way under traffic");
          end
          default: begin
            // invalidate of a line modified by one core and used by nobody else
            logic [47:0] addr;
            logic [511:0] old_data;
            logic [1:0] old_poison;
            logic [511:0] after;
            logic [1:0] after_poison;
            int core;
            bit reached;
            core = int'($urandom_range(CORES - 1));
            addr = csr_address(int'($urandom_range(BANKS - 1)), int'($urandom_range(SETS - 1)));
            push(core, CMD_STORE, {addr[47:6], 3'd3, 3'd0});
            invalidates++;
            csr_mnt_wait_state(core, addr, ST_M, 5000, reached);
            if (!reached) begin
              $display("MNT note: line %h left core %0d before it was seen modified", addr, core);
              missed++;
              continue;
            end
            memory_line(addr[47:6], old_data, old_poison);
            csr_mnt_address(CSR_MNT_INVALIDATE, addr, "invalidate under traffic");
            memory_line(addr[47:6], after, after_poison);
            if (after != old_data || after_poison != old_poison)
              csr_fail(addr, "memory changed by an invalidate under traffic");
            for (int other = 0; other < CORES; other++)
              if (yl2_ref_l1_state(other, longint'(addr[47:6])) != ST_I)
                yl2_ref_fail(other, longint'(addr), "line held after an invalidate under traffic");
            yl2_ref_set_line(longint'(addr[47:6]), old_data, int'(old_poison));
            push((core + 3) % CORES, CMD_READ_UNCACHED, addr);
          end
        endcase
        run_cycles(int'($urandom_range(300)));
      end
      if (missed * 2 > invalidates)
        csr_fail(0, $sformatf("only %0d of %0d invalidates under traffic found their line modified",
                              invalidates - missed, invalidates));
      checkpoint();
    endtask

    static function automatic logic [511:0] csr_memory_data(input logic [47:0] addr);
      logic [511:0] data;
      logic [1:0] poison;
      memory_line(addr[47:6], data, poison);
      return data;
    endfunction

    static function automatic int csr_memory_poison(input logic [47:0] addr);
      logic [511:0] data;
      logic [1:0] poison;
      memory_line(addr[47:6], data, poison);
      return int'(poison);
    endfunction

    // flush-all

    // every way of every set: even tags dirty, odd tags clean, set 0 left in the L1s
    static task automatic csr_flush_fill_cache();
      int count;
      logic [47:0] batch[CORES][$];
      for (int core = 0; core < CORES; core++) begin
        capacity[core] = 64;
        max_outstanding[core] = 8;
      end
      count = 0;
      for (int set = 0; set < SETS; set++)
        for (int bank = 0; bank < BANKS; bank++)
          for (int tag = 0; tag < 16; tag++) begin
            logic [47:0] addr;
            int core;
            bit keep;
            addr = address(bank, set, CSR_FLUSH_TAG + longint'(tag), tag % 8);
            core = count % CORES;
            keep = set == 0;
            count++;
            push(core, tag % 2 == 0 ? CMD_STORE : CMD_LOAD, addr);
            if (!keep) batch[core].push_back(addr);
            if (keep && tag % 4 == 1) push((core + 1) % CORES, CMD_LOAD, addr);
            if (batch[core].size() == 8) begin
              for (int i = 0; i < 8; i++) push(core, CMD_EVICT, batch[core][i]);
              batch[core].delete();
            end
          end
      for (int core = 0; core < CORES; core++)
        for (int i = 0; i < batch[core].size(); i++) push(core, CMD_EVICT, batch[core][i]);
      wait_idle(64);
    endtask

    static task automatic csr_flush_start(output longint start);
      logic [31:0] status;
      bit error;
      logic [31:0] unused;
      start = cycle_count;
      csr_access(1'b1, csr_off("FLUSH_CMD"), 32'h1, 4'hF, unused, error);
      if (error) csr_fail(0, "FLUSH_CMD refused while idle");
      csr_read("STATUS", status);
      if (!status[2] && !irq) csr_fail(0, $sformatf("STATUS %h not busy right after FLUSH_CMD", status));
      csr_write_refused("FLUSH_CMD", 32'h1, "flush-all busy");
      csr_write_refused("MNT_CMD", 32'(CSR_MNT_CLEAN), "flush-all busy");
    endtask

    static task automatic csr_flush_wait(input longint start, input int limit, output longint done);
      done = -1;
      for (int count = 0; count < limit; count++) begin
        @(negedge clk);
        if (irq) begin
          done = cycle_count;
          break;
        end
      end
      if (done < 0) begin
        csr_fail(0, $sformatf("flush-all not done after %0d cycles", limit));
        return;
      end
      csr_expect("IRQ_STATUS", 32'h1 << CSR_IRQ_FLUSH_DONE, 32'h7F, "flush-all done");
      csr_expect("STATUS", 32'h1, 32'h7, "flush-all done");
      csr_clear_status(32'h1 << CSR_IRQ_FLUSH_DONE);
      @(negedge clk);
      if (irq) csr_fail(0, "irq still high after clearing the flush-all done bit");
    endtask

    static task automatic test_flush_idle();
      int valid_before;
      int dirty_before;
      int valid_after;
      int dirty_after;
      int held;
      longint start;
      longint done;
      real rate;

      csr_write("PREF_CTRL", 32'h0);
      csr_flush_fill_cache();
      valid_before = csr_valid_lines(dirty_before);
      held = 0;
      for (int index = 0; index < yl2_ref_line_count(); index++)
        for (int core = 0; core < CORES; core++)
          if (yl2_ref_l1_state(core, yl2_ref_line_at(index)) != ST_I) held++;
      csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_FLUSH_DONE);
      csr_flush_start(start);
      csr_flush_wait(start, 400_000, done);
      if (done < 0) return;
      rate = real'(valid_before) / real'(done - start);
      $display("FLUSH full cache: %0d of %0d lines valid, %0d dirty in the L2, %0d L1 copies",
               valid_before, 4 * SETS * 16, dirty_before, held);
      $display("FLUSH done in %0d cycles, %.3f lines per cycle", done - start, rate);

      wait_idle(32);
      valid_after = csr_valid_lines(dirty_after);
      if (valid_after != 0) csr_fail(0, $sformatf("%0d lines still valid after an idle flush-all",
                                                  valid_after));
      for (int index = 0; index < yl2_ref_line_count(); index++) begin
        logic [47:0] addr;
        addr = {42'(yl2_ref_line_at(index)), 6'd0};
        for (int core = 0; core < CORES; core++)
          if (yl2_ref_l1_state(core, longint'(addr[47:6])) != ST_I)
            yl2_ref_fail(core, longint'(addr), "L1 still holds a line after flush-all");
        csr_expect_memory_latest(addr, "memory after an idle flush-all");
      end
      csr_write("IRQ_ENABLE", 32'h0);
    endtask

    static task automatic csr_flush_traffic_round(input int warm, input string what);
      longint start;
      longint done;
      csr_mnt_traffic_setup(384);
      for (int core = 0; core < CORES; core++) begin
        issue_pct[core] = 100;
        snoop_ready_pct[core] = 90;
        grant_ready_pct[core] = 90;
      end
      run_cycles(warm);
      csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_FLUSH_DONE);
      csr_flush_start(start);
      csr_flush_wait(start, 400_000, done);
      if (done >= 0) $display("FLUSH under traffic done in %0d cycles", done - start);
      random_all(1'b0);
      wait_idle(32);
      for (int index = 0; index < yl2_ref_line_count(); index++) begin
        logic [47:0] addr;
        addr = {42'(yl2_ref_line_at(index)), 6'd0};
        yl2_ref_window_final(longint'(addr[47:6]), csr_memory_data(addr), csr_memory_poison(addr), start,
                             what);
      end
      csr_write("IRQ_ENABLE", 32'h0);
      check_inclusion(what);
    endtask

    static task automatic test_flush_traffic();
      csr_flush_traffic_round(4000, "memory after flush-all under traffic");
      random_all(1'b1);
      run_cycles(3000);
      csr_flush_traffic_round(500, "memory after a second flush-all under traffic");
    endtask

    // every core and the I/O port on shared lines while flush-all runs
    static task automatic test_flush_io_traffic();
      longint start;
      longint done;
      csr_mnt_traffic_setup(256);
      io_regions(4, 16, 1'b0);
      for (int core = 0; core < CORES; core++) begin
        issue_pct[core] = 100;
        snoop_ready_pct[core] = 90;
        grant_ready_pct[core] = 90;
      end
      u_io.id_count = 6;
      u_io.issue_pct = 40;
      u_io.long_pct = 10;
      u_io.random_on = 1'b1;
      run_cycles(3000);

      csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_FLUSH_DONE);
      csr_flush_start(start);
      csr_flush_wait(start, 400_000, done);
      if (done >= 0) $display("FLUSH under core and I/O traffic done in %0d cycles", done - start);
      u_io.random_on = 1'b0;
      random_all(1'b0);
      io_wait(32);
      for (int index = 0; index < yl2_ref_line_count(); index++) begin
        logic [47:0] addr;
        addr = {42'(yl2_ref_line_at(index)), 6'd0};
        yl2_ref_window_final(longint'(addr[47:6]), csr_memory_data(addr), csr_memory_poison(addr), start,
                             "memory after flush-all under core and I/O traffic");
      end
      csr_write("IRQ_ENABLE", 32'h0);
      check_inclusion("flush-all under core and I/O traffic");
      u_io.report();
    endtask

    // reset in the middle of a flush under traffic
    static task automatic test_flush_reset();
      longint start;
      int delay;
      logic [31:0] status;
      csr_mnt_traffic_setup(384);
      run_cycles(3000);
      csr_write("IRQ_ENABLE", 32'h7F);
      csr_flush_start(start);
      delay = 50 + int'($urandom_range(3000));
      run_cycles(delay);
      csr_read("STATUS", status);
      $display("FLUSH reset %0d cycles into the flush, STATUS %h", delay, status);

      reset_assert();
      run_cycles(3 + int'($urandom_range(10)));
      reset_models();
      for (int core = 0; core < CORES; core++)
        push(core, CMD_LOAD, address(core % BANKS, core * 9 % SETS, 970 + longint'(core), 0));
      reset_release();
      csr_check_all_reset("after a reset during flush-all");
      @(negedge clk);
      if (irq) csr_fail(0, "irq high after a reset during flush-all");
      wait_idle(20);

      csr_flush_traffic_round(3000, "memory after a flush-all that followed a reset");
    endtask

    // error log

    static task automatic csr_expect_log(input int kind, input int bank, input int way,
                                         input int beat, input logic [47:0] addr,
                                         input bit check_address, input int set, input int overflow,
                                         input string what);
      logic [31:0] log;
      logic [31:0] low;
      logic [31:0] high;
      logic [31:0] set_value;
      logic [47:0] logged;
      csr_read("ERR_LOG", log);
      csr_read("ERR_ADDR_LO", low);
      csr_read("ERR_ADDR_HI", high);
      csr_read("ERR_SET", set_value);
      logged = {high[15:0], low};
      $display("CSR %s: ERR_LOG %h address %h set %0d", what, log, logged, set_value);
      if (!log[0]) begin
        csr_fail(addr, $sformatf("%s: log not valid (ERR_LOG %h)", what, log));
        return;
      end
      if (overflow >= 0 && int'(log[1]) != overflow)
        csr_fail(addr, $sformatf("%s: overflow %0d, expected %0d", what, log[1], overflow));
      if (int'(log[7:4]) != kind)
        csr_fail(addr, $sformatf("%s: kind %0d, expected %0d", what, log[7:4], kind));
      if (bank >= 0 && int'(log[9:8]) != bank)
        csr_fail(addr, $sformatf("%s: bank %0d, expected %0d", what, log[9:8], bank));
      if (way >= 0 && int'(log[13:10]) != way)
        csr_fail(addr, $sformatf("%s: way %0d, expected %0d", what, log[13:10], way));
      if (kind == CSR_LOG_DATA && int'(log[14]) != beat)
        csr_fail(addr, $sformatf("%s: beat %0d, expected %0d", what, log[14], beat));
      if (kind == CSR_LOG_DATA && log[31:16] == '0) csr_fail(addr, {what, ": syndrome zero"});
      if (check_address && logged[47:6] != addr[47:6])
        csr_fail(addr, $sformatf("%s: logged address %h, expected line %h", what, logged,
                                 {addr[47:6], 6'd0}));
      if (set >= 0 && int'(set_value) != set)
        csr_fail(addr, $sformatf("%s: ERR_SET %0d, expected %0d", what, set_value, set));
    endtask

    // a dirty L2 line with two flipped bits in one word, poisoned in the model
    static task automatic csr_double_error(input logic [47:0] addr, input int beat, input int word,
                                           output int way);
      int sub;
      int row;
      push(1, CMD_STORE, {addr[47:6], 3'(4 * beat + 1), 3'd0});
      push(1, CMD_EVICT, addr);
      wait_idle(20);
      way = -1;
      if (!csr_data_place(addr, beat, sub, row, way)) return;
      @(negedge clk);
      csr_flip_data(addr, beat, word, 3);
      csr_flip_data(addr, beat, word, 20);
      yl2_ref_poison_beats(longint'(addr[47:6]), 1 << beat);
    endtask

    static task automatic test_csr_err_log();
      logic [47:0] first;
      logic [47:0] second;
      logic [47:0] lines[BANKS];
      int way;
      int ways[BANKS];
      longint start;
      csr_grant_t grant;

      csr_write("IRQ_ENABLE", 32'h1F);
      csr_clear_counters();

      // first uncorrectable data error, with address bits above 32
      csr_next_tag += 8;
      first = address(2, 37 % SETS, (longint'(1) << (TAG_BITS - 1)) | 64'h2A5_0000 | csr_next_tag, 0);
      csr_double_error(first, 1, 5, way);
      start = cycle_count;
      push(0, CMD_LOAD, first);
      csr_wait_grant(0, first[47:6], start);
      if (!csr_find_grant(0, first[47:6], start, grant) || grant.poison != 2'b10)
        csr_fail(first, "load of a word with two flipped bits not poisoned on beat 1 alone");
      csr_expect_log(CSR_LOG_DATA, 2, way, 1, first, 1'b1, csr_set(first), 0, "first data error");
      csr_expect("IRQ_STATUS", 32'h1 << CSR_IRQ_DATA, 32'h7F, "first data error");
      csr_check_irq("first data error");

      // a second one keeps the first and sets overflow
      second = csr_address(0, 41);
      csr_double_error(second, 0, 2, way);
      push(3, CMD_READ_UNCACHED, second);
      wait_idle(20);
      csr_expect_log(CSR_LOG_DATA, 2, -1, 1, first, 1'b1, csr_set(first), 1, "second data error");
      csr_expect("IRQ_STATUS", (32'h1 << CSR_IRQ_DATA) | (32'h1 << CSR_IRQ_OVERFLOW), 32'h7F,
                 "second data error");
      csr_expect_counter(2, CSR_EV_DATA_UNCORRECTABLE, 1, "first data error");
      csr_expect_counter(0, CSR_EV_DATA_UNCORRECTABLE, 1, "second data error");

      // clearing the log clears the overflow too
      csr_write("ERR_LOG", 32'h1);
      csr_expect("ERR_LOG", 32'h0, 32'h3, "after clearing the log");
      csr_clear_status(32'h1F);
      csr_check_irq("after clearing the status");

      // four banks report at once
      csr_clear_counters();
      for (int bank = 0; bank < BANKS; bank++) begin
        lines[bank] = csr_address(bank, 51);
        csr_double_error(lines[bank], bank % 2, bank, ways[bank]);
      end
      @(negedge clk);
      for (int bank = 0; bank < BANKS; bank++) push(4 + bank, CMD_LOAD, lines[bank]);
      wait_idle(20);
      for (int bank = 0; bank < BANKS; bank++)
        csr_expect_counter(bank, CSR_EV_DATA_UNCORRECTABLE, 1, "four banks at once");
      begin
        logic [31:0] log;
        logic [31:0] low;
        logic [31:0] high;
        int bank;
        csr_read("ERR_LOG", log);
        csr_read("ERR_ADDR_LO", low);
        csr_read("ERR_ADDR_HI", high);
        bank = int'(log[9:8]);
        if (!log[0] || !log[1])
          csr_fail(0, $sformatf("four errors at once: ERR_LOG %h, expected valid and overflow", log));
        else
          csr_expect_log(CSR_LOG_DATA, bank, ways[bank], bank % 2, lines[bank], 1'b1,
                         csr_set(lines[bank]), 1, "four errors at once");
      end
      csr_write("ERR_LOG", 32'h1);
      csr_clear_status(32'h1F);
      run_cycles(50);
      csr_expect("ERR_LOG", 32'h0, 32'h3, "four errors at once, after the clear");
      csr_expect("IRQ_STATUS", 32'h0, 32'h7F, "four errors at once, after the clear");

      // memory read error poisons the fill and the bank goes on
      // Both beats of the fill return the error, and the second one sets the overflow bit.
      begin
        logic [47:0] addr;
        logic [47:0] next;
        addr = csr_address(1, 60);
        csr_memory_knob_errors(1, 100);
        yl2_ref_poison_beats(longint'(addr[47:6]), 3);
        start = cycle_count;
        push(5, CMD_LOAD, addr);
        wait_idle(20);
        csr_memory_knob_errors(1, 0);
        if (!csr_find_grant(5, addr[47:6], start, grant) || grant.poison != 2'b11)
          csr_fail(addr, "fill answered with a read error not poisoned on both beats");
        csr_expect_log(CSR_LOG_READ_RESPONSE, 1, 0, 0, addr, 1'b1, -1, 1, "read response error");
        csr_expect("IRQ_STATUS", (32'h1 << CSR_IRQ_MEM_READ) | (32'h1 << CSR_IRQ_OVERFLOW), 32'h7F,
                   "read response error");
        csr_check_irq("read response error");
        next = csr_address(1, 61);
        start = cycle_count;
        push(6, CMD_STORE, next);
        wait_idle(20);
        if (!csr_find_grant(6, next[47:6], start, grant))
          csr_fail(next, "bank 1 serves no miss after a read response error");
      end
      csr_write("ERR_LOG", 32'h1);
      csr_clear_status(32'h1F);

      // write response error from a clean of a dirty line
      begin
        logic [47:0] addr;
        addr = csr_address(3, 62);
        push(2, CMD_STORE, addr);
        push(2, CMD_EVICT, addr);
        wait_idle(20);
        csr_memory_knob_errors(3, 100);
        csr_mnt_address(CSR_MNT_CLEAN, addr, "clean answered with a write error");
        wait_idle(20);
        csr_memory_knob_errors(3, 0);
        csr_expect_log(CSR_LOG_WRITE_RESPONSE, 3, 0, 0, addr, 1'b1, -1, 0, "write response error");
        csr_expect("IRQ_STATUS", 32'h1 << CSR_IRQ_MEM_WRITE, 32'h7F, "write response error");
        csr_check_irq("write response error");
        start = cycle_count;
        push(2, CMD_LOAD, csr_address(3, 63));
        wait_idle(20);
      end
      csr_write("ERR_LOG", 32'h1);
      csr_clear_status(32'h7F);
      csr_write("IRQ_ENABLE", 32'h0);
    endtask

    // patrol scrub

    static function automatic logic [63:0] csr_scrub_read_site(
        input csr_scrub_site_t site);
      case (site.kind)
        CSR_SITE_TAG: return csr_tag_word(site.bank, site.set, site.way);
        CSR_SITE_STATE: return csr_state_word(site.bank, site.set, site.way);
        default: return 64'(csr_data_word(site.addr, site.beat, site.word));
      endcase
    endfunction

    static task automatic csr_scrub_add(input logic [47:0] addr, input int kind, input int beat,
                                        input int word, input int bit_index, input int second_bit);
      csr_scrub_site_t site;
      logic [DIR_BITS-1:0] dir;
      site.addr = addr;
      site.kind = kind;
      site.bank = csr_bank(addr);
      site.set = csr_set(addr);
      site.beat = beat;
      site.word = word;
      site.done = 1'b0;
      if (!dir_lookup(addr[47:6], site.way, dir)) begin
        csr_fail(addr, "scrub site not present");
        return;
      end
      site.good = csr_scrub_read_site(site);
      @(negedge clk);
      case (kind)
        CSR_SITE_TAG: csr_flip_tag(site.bank, site.set, site.way * tag_word_bits + bit_index);
        CSR_SITE_STATE: csr_flip_state(site.bank, site.set, site.way * state_word_bits + bit_index);
        default: begin
          csr_flip_data(addr, beat, word, bit_index);
          if (second_bit >= 0) csr_flip_data(addr, beat, word, second_bit);
        end
      endcase
      csr_scrub_sites.push_back(site);
    endtask

    // waits until every site reads back changed from its corrupted value
    static task automatic csr_scrub_wait_sites(input int limit, output bit all_done);
      logic [63:0] corrupted[$];
      foreach (csr_scrub_sites[i]) corrupted.push_back(csr_scrub_read_site(csr_scrub_sites[i]));
      all_done = 1'b0;
      for (int count = 0; count < limit && !all_done; count++) begin
        @(negedge clk);
        all_done = 1'b1;
        foreach (csr_scrub_sites[i]) begin
          if (!csr_scrub_sites[i].done && csr_scrub_read_site(csr_scrub_sites[i]) != corrupted[i])
            csr_scrub_sites[i].done = 1'b1;
          if (!csr_scrub_sites[i].done) all_done = 1'b0;
        end
      end
    endtask

    // traffic on odd sets, errors on even ones
    static task automatic csr_scrub_traffic(input bit on);
      if (on) begin
        for (int index = 0; index < 96; index++)
          pool.push_back(make_line(index % BANKS, (2 * int'($urandom_range(SETS / 2 - 1)) + 1) % SETS,
                                   longint'(index) + 1000, SET_BITS));
        for (int core = 0; core < CORES; core++) begin
          issue_pct[core] = 60;
          capacity[core] = 24;
        end
      end
      random_all(on);

      // cores 3 and 4 keep a shared line through the scrub, so they make no random evictions
      random_on[3] = 1'b0;
      random_on[4] = 1'b0;
    endtask

    static task automatic test_scrub_errors();
      logic [47:0] lines[6];
      bit all_done;
      logic [DIR_BITS-1:0] dir_before;
      longint count;

      csr_write("IRQ_ENABLE", 32'h1F);
      csr_write("PREF_CTRL", 32'h0);
      for (int index = 0; index < 6; index++) begin
        lines[index] = csr_address(index % BANKS, 2 + 4 * index);
        if (index % 2 == 0) push(1, CMD_STORE, {lines[index][47:6], 3'(index), 3'd0});
        else push(1, CMD_LOAD, lines[index]);
        push(1, CMD_EVICT, lines[index]);
      end
      wait_idle(20);
      push(3, CMD_LOAD, lines[5]);
      wait_idle(8);
      push(4, CMD_LOAD, lines[5]);
      wait_idle(20);
      begin
        int way;
        void'(dir_lookup(lines[5][47:6], way, dir_before));
      end
      csr_clear_counters();

      csr_scrub_traffic(1'b1);
      run_cycles(500);
      csr_scrub_sites.delete();
      csr_scrub_add(lines[0], CSR_SITE_DATA, 0, 3, 5, -1);
      csr_scrub_add(lines[1], CSR_SITE_DATA, 1, 7, 38, -1);
      csr_scrub_add(lines[2], CSR_SITE_DATA_DOUBLE, 1, 2, 3, 17);
      csr_scrub_add(lines[3], CSR_SITE_TAG, 0, 0, 1, -1);
      csr_scrub_add(lines[4], CSR_SITE_STATE, 0, 0, 5, -1);
      csr_scrub_add(lines[5], CSR_SITE_DATA, 0, 6, 12, -1);
      yl2_ref_poison_beats(longint'(lines[2][47:6]), 2);

      csr_write("SCRUB_INTERVAL", 32'd64);
      csr_write("SCRUB_CTRL", 32'h1);
      csr_scrub_wait_sites(3 * SETS * 64 + 2000, all_done);
      csr_write("SCRUB_CTRL", 32'h0);
      csr_scrub_traffic(1'b0);
      wait_idle(32);
      if (!all_done) begin
        foreach (csr_scrub_sites[i])
          if (!csr_scrub_sites[i].done)
            csr_fail(csr_scrub_sites[i].addr, $sformatf("scrub never rewrote the site of kind %0d",
                                                    csr_scrub_sites[i].kind));
        return;
      end

      // corrected words are back, the double error stays poisoned
      foreach (csr_scrub_sites[i]) begin
        if (csr_scrub_sites[i].kind == CSR_SITE_DATA_DOUBLE) continue;
        if (csr_scrub_read_site(csr_scrub_sites[i]) != csr_scrub_sites[i].good)
          csr_fail(csr_scrub_sites[i].addr, $sformatf("scrubbed site of kind %0d holds %h, expected %h",
                                                  csr_scrub_sites[i].kind,
                                                  csr_scrub_read_site(csr_scrub_sites[i]),
                                                  csr_scrub_sites[i].good));
      end
      csr_expect_counter(0, CSR_EV_DATA_CORRECTED, 1, "scrub of one flipped data bit");
      csr_expect_counter(1, CSR_EV_DATA_CORRECTED, 2, "scrub of flipped data and check bits");
      csr_expect_counter(2, CSR_EV_DATA_UNCORRECTABLE, 1, "scrub of two flipped bits");
      csr_expect_counter(3, CSR_EV_TAG_CORRECTED, 1, "scrub of a flipped tag bit");
      csr_expect_counter(0, CSR_EV_STATE_CORRECTED, 1, "scrub of a flipped state bit");
      for (int bank = 0; bank < BANKS; bank++) begin
        csr_expect_counter(bank, CSR_EV_TAG_FATAL, 0, "scrub");
        csr_expect_counter(bank, CSR_EV_STATE_FATAL, 0, "scrub");
      end
      csr_expect_log(CSR_LOG_DATA, 2, csr_scrub_sites[2].way, 1, lines[2], 1'b1, csr_set(lines[2]), 0,
                     "scrub of two flipped bits");
      csr_expect("IRQ_STATUS", 32'h1 << CSR_IRQ_DATA, 32'h7F, "scrub errors");
      csr_check_irq("scrub errors");

      // coherence state unchanged by the scrub
      check_dir(lines[5], dir_before[10:3], dir_before[14] ? int'(dir_before[13:11]) : -1,
                int'(dir_before[2]), "line shared during the scrub");
      csr_expect_l1(lines[5], 8'b0001_1000, ST_S, "line shared during the scrub");
      begin
        csr_grant_t grant;
        longint start;
        start = cycle_count;
        push(6, CMD_LOAD, lines[2]);
        csr_wait_grant(6, lines[2][47:6], start);
        if (!csr_find_grant(6, lines[2][47:6], start, grant) || grant.poison != 2'b10)
          csr_fail(lines[2], "line scrubbed with two flipped bits not read poisoned on beat 1");
      end
      csr_write("ERR_LOG", 32'h1);
      csr_clear_status(32'h7F);
      csr_write("IRQ_ENABLE", 32'h0);
    endtask

    // the time between the corrections of two sets follows the interval
    static task automatic csr_scrub_rate_round(input int interval, input int effective);
      logic [47:0] near_addr;
      logic [47:0] far_addr;
      int near_set;
      int far_set;
      longint near_cycle;
      longint far_cycle;
      logic [CSR_WORD_BITS-1:0] near_bad;
      logic [CSR_WORD_BITS-1:0] far_bad;
      longint distance;
      longint expected;
      bit traffic[CORES];

      // the set-up and the flips need idle ports, so the random traffic pauses until the scrub starts
      for (int core = 0; core < CORES; core++) traffic[core] = random_on[core];
      random_all(1'b0);
      near_set = 4;
      far_set = 4 + SETS / 2;
      near_addr = csr_address(1, near_set);
      far_addr = csr_address(1, far_set);
      push(2, CMD_LOAD, near_addr);
      push(2, CMD_LOAD, far_addr);
      push(2, CMD_EVICT, near_addr);
      push(2, CMD_EVICT, far_addr);
      wait_idle(20);
      @(negedge clk);
      csr_flip_data(near_addr, 0, 1, 4);
      csr_flip_data(far_addr, 0, 1, 4);
      near_bad = csr_data_word(near_addr, 0, 1);
      far_bad = csr_data_word(far_addr, 0, 1);
      for (int core = 0; core < CORES; core++) random_on[core] = traffic[core];
      csr_write("SCRUB_INTERVAL", 32'(interval));
      csr_write("SCRUB_CTRL", 32'h1);
      near_cycle = -1;
      far_cycle = -1;
      for (int count = 0; count < 3 * SETS * effective && (near_cycle < 0 || far_cycle < 0); count++)
      begin
        @(negedge clk);
        if (near_cycle < 0 && csr_data_word(near_addr, 0, 1) != near_bad) near_cycle = cycle_count;
        if (far_cycle < 0 && csr_data_word(far_addr, 0, 1) != far_bad) far_cycle = cycle_count;
      end
      csr_write("SCRUB_CTRL", 32'h0);
      if (near_cycle < 0 || far_cycle < 0) begin
        csr_fail(near_addr, $sformatf("interval %0d: sets %0d and %0d scrubbed at %0d and %0d", interval,
                                 near_set, far_set, near_cycle, far_cycle));
        return;
      end
      distance = near_cycle < far_cycle ? far_cycle - near_cycle : near_cycle - far_cycle;
      expected = longint'(SETS) / 2 * longint'(effective);
      $display("SCRUB interval %0d: sets %0d apart corrected %0d cycles apart, expected %0d",
               interval, SETS / 2, distance, expected);
      if (distance < expected - 64 || distance > expected + 64)
        csr_fail(near_addr, $sformatf("interval %0d: %0d cycles between scrubs of sets %0d apart, expected %0d",
                                 interval, distance, SETS / 2, expected));
    endtask

    static task automatic test_scrub_rate();
      csr_write("PREF_CTRL", 32'h0);
      csr_scrub_traffic(1'b1);
      csr_scrub_rate_round(100, 100);
      csr_scrub_rate_round(10, 64);
      csr_scrub_rate_round(250, 250);
      csr_scrub_traffic(1'b0);
      wait_idle(20);
    endtask

    // uncorrectable state of a shared line and an uncorrectable tag found by the scrub
    static task automatic test_scrub_fatal();
      logic [47:0] shared_line;
      logic [47:0] tag_line;
      int shared_way;
      int tag_way;
      logic [DIR_BITS-1:0] dir;
      bit all_done;
      int writes;

      csr_write("IRQ_ENABLE", 32'h1F);
      csr_write("PREF_CTRL", 32'h0);
      shared_line = csr_address(0, 6);
      tag_line = csr_address(3, 10);
      push(1, CMD_LOAD, shared_line);
      wait_idle(8);
      push(2, CMD_LOAD, shared_line);
      push(3, CMD_LOAD, tag_line);
      push(3, CMD_EVICT, tag_line);
      wait_idle(20);
      void'(dir_lookup(shared_line[47:6], shared_way, dir));
      void'(dir_lookup(tag_line[47:6], tag_way, dir));
      writes = csr_writes_of(shared_line[47:6]);
      csr_clear_counters();

      csr_scrub_sites.delete();
      csr_scrub_add(shared_line, CSR_SITE_STATE, 0, 0, 4, -1);
      @(negedge clk);
      csr_flip_state(0, csr_set(shared_line), shared_way * state_word_bits + 9);
      csr_scrub_add(tag_line, CSR_SITE_TAG, 0, 0, tag_word_bits - 1, -1);
      @(negedge clk);
      csr_flip_tag(3, csr_set(tag_line), tag_way * tag_word_bits + tag_word_bits - 2);
      yl2_ref_poison_beats(longint'(shared_line[47:6]), 3);
      yl2_ref_state_lost(longint'(shared_line[47:6]));

      csr_write("SCRUB_INTERVAL", 32'd64);
      csr_write("SCRUB_CTRL", 32'h1);
      csr_scrub_wait_sites(3 * SETS * 64 + 2000, all_done);
      run_cycles(200);
      csr_write("SCRUB_CTRL", 32'h0);
      wait_idle(32);

      csr_expect_l1(shared_line, 8'h00, ST_I, "line with an uncorrectable state word");
      if (csr_writes_of(shared_line[47:6]) == writes)
        csr_fail(shared_line, "line with an uncorrectable state word not written back");
      else begin
        logic [511:0] data;
        logic [1:0] poison;
        memory_line(shared_line[47:6], data, poison);
        if (poison != 2'b11)
          csr_fail(shared_line, $sformatf("line with lost state written back with poison %b", poison));
      end
      csr_expect_counter(0, CSR_EV_STATE_FATAL, 1, "uncorrectable state word");
      csr_expect_counter(3, CSR_EV_TAG_FATAL, 1, "uncorrectable tag word");
      begin
        logic [31:0] log;
        csr_read("ERR_LOG", log);
        if (int'(log[9:8]) == 0)
          csr_expect_log(CSR_LOG_FATAL, 0, shared_way, 0, shared_line, 1'b1, csr_set(shared_line), 1,
                         "uncorrectable state word logged first");
        else
          csr_expect_log(CSR_LOG_FATAL, 3, tag_way, 0, tag_line, 1'b0, csr_set(tag_line), 1,
                         "uncorrectable tag word logged first");
      end
      csr_expect("IRQ_STATUS", (32'h1 << CSR_IRQ_FATAL) | (32'h1 << CSR_IRQ_OVERFLOW), 32'h7F,
                 "fatal scrub errors");

      // neither way takes a new line
      for (int index = 0; index < 20; index++) begin
        logic [47:0] fresh;
        int way;
        fresh = csr_address(index % 2 == 0 ? 0 : 3, index % 2 == 0 ? 6 : 10);
        push(4, CMD_LOAD, fresh);
        wait_idle(8);
        if (!dir_lookup(fresh[47:6], way, dir)) csr_fail(fresh, "line held in an L1 is absent");
        else if (way == (index % 2 == 0 ? shared_way : tag_way))
          csr_fail(fresh, $sformatf("line allocated in way %0d, taken out of use", way));
        push(4, CMD_EVICT, fresh);
        wait_idle(8);
      end
      csr_write("ERR_LOG", 32'h1);
      csr_clear_status(32'h7F);
      csr_write("IRQ_ENABLE", 32'h0);

      // The end-of-test back door check would read the retired ways as present lines,
      // whose words the specification leaves open, so the test ends here.
      for (int core = 0; core < CORES; core++) push(core, CMD_FLUSH, '0);
      wait_idle(64);
      finish(yl2_ref_errors() == 0, "reference model");
    endtask

    // partitioning

    static function automatic logic [31:0] csr_part_class_map();
      logic [31:0] map;
      map = '0;
      for (int source = 0; source < 9; source++) map |= 32'(source < 8 ? source / 2 : 3) << (2 * source);
      return map;
    endfunction

    static function automatic bit csr_part_way_allowed(input logic [15:0] mask, input int way);
      return mask == 0 || mask[way];
    endfunction

    static function automatic void csr_part_check(input string what);
      foreach (csr_part_owner_core[line]) begin
        int way;
        logic [DIR_BITS-1:0] dir;
        int class_index;
        class_index = csr_part_owner_core[line] / 2;
        if (!dir_lookup(line, way, dir)) continue;
        if (!csr_part_way_allowed(csr_part_masks[class_index], way))
          csr_fail({line, 6'd0}, $sformatf("%s: line of class %0d in way %0d, mask %h", what,
                                           class_index, way, csr_part_masks[class_index]));
      end
    endfunction

    static task automatic csr_part_program(input logic [15:0] mask0, input logic [15:0] mask1,
                                           input logic [15:0] mask2, input logic [15:0] mask3);
      csr_part_masks[0] = mask0;
      csr_part_masks[1] = mask1;
      csr_part_masks[2] = mask2;
      csr_part_masks[3] = mask3;
      csr_write("CLASS_MAP", csr_part_class_map());
      csr_write("WAY_MASK0", 32'(mask0));
      csr_write("WAY_MASK1", 32'(mask1));
      csr_write("WAY_MASK2", 32'(mask2));
      csr_write("WAY_MASK3", 32'(mask3));
      csr_expect("CLASS_MAP", csr_part_class_map(), 32'hFFFF_FFFF, "class map");
    endtask

    static task automatic csr_part_allocate(input int core, input logic [47:0] addr,
                                            input bit dirty);
      csr_part_owner_core[addr[47:6]] = core;
      push(core, dirty ? CMD_STORE : CMD_LOAD, addr);
      push(core, CMD_EVICT, addr);
    endtask

    static task automatic test_part_classes();
      int sets[4] = '{9, 10, 11, 12};
      csr_write("PREF_CTRL", 32'h0);
      csr_part_program(16'h000F, 16'h00F0, 16'h0F00, 16'hF000);

      // six lines per core in each set, more than the class holds
      csr_part_owner_core.delete();
      for (int index = 0; index < 4; index++)
        for (int round = 0; round < 6; round++)
          for (int core = 0; core < CORES; core++)
            csr_part_allocate(core, csr_address(index, sets[index]), 1'((round + core) % 2));
      wait_idle(32);
      csr_part_check("disjoint masks");

      // allocation by WriteUncached misses, in the writer's class
      for (int core = 0; core < CORES; core++) begin
        logic [47:0] addr;
        addr = csr_address(core % BANKS, 13);
        csr_part_owner_core[addr[47:6]] = core;
        push_write(core, addr, 64'hFFFF_FFFF_FFFF_FFFF, 1'b1);
      end
      wait_idle(32);
      csr_part_check("WriteUncached allocations");

      // hits are served from any way
      foreach (csr_part_owner_core[line]) begin
        int way;
        logic [DIR_BITS-1:0] dir;
        int core;
        int reads;
        csr_grant_t grant;
        longint start;
        if (!dir_lookup(line, way, dir)) continue;
        core = (csr_part_owner_core[line] + 4) % CORES;
        reads = csr_reads_of(line);
        start = cycle_count;
        push(core, CMD_READ_UNCACHED, {line, 6'd0});
        wait_idle(8);
        if (csr_reads_of(line) != reads)
          csr_fail({line, 6'd0}, $sformatf("read by class %0d of a line in way %0d went to memory",
                                           core / 2, way));
        if (!csr_find_grant(core, line, start, grant))
          csr_fail({line, 6'd0}, "read of a line in another class's way not granted");
      end

      // a narrower mask applies to later misses
      csr_part_program(16'h0003, 16'h00F0, 16'h0F00, 16'hF000);
      csr_part_owner_core.delete();
      for (int round = 0; round < 6; round++) begin
        csr_part_allocate(0, csr_address(1, 10), 1'(round % 2));
        csr_part_allocate(1, csr_address(2, 14), 1'b0);
      end
      wait_idle(32);
      csr_part_check("mask changed to two ways");

      // a zero mask allows every way
      csr_part_program(16'h0003, 16'h0000, 16'h0F00, 16'hF000);
      csr_part_owner_core.delete();
      begin
        int present;
        logic [47:0] lines[$];
        for (int round = 0; round < 20; round++) begin
          logic [47:0] addr;
          addr = csr_address(3, 15);
          lines.push_back(addr);
          csr_part_allocate(2, addr, 1'b0);
        end
        wait_idle(32);
        present = 0;
        foreach (lines[i]) begin
          int way;
          logic [DIR_BITS-1:0] dir;
          if (dir_lookup(lines[i][47:6], way, dir)) present++;
        end
        if (present <= 4)
          csr_fail(lines[0], $sformatf("zero mask: %0d of 20 lines present in the set", present));
      end
      csr_part_program(16'h0, 16'h0, 16'h0, 16'h0);
    endtask

    // corrupts the tag code word of a clean line no L1 holds, two data bits so that
    // the word names a line no test uses
    static task automatic csr_part_break_tag(input logic [47:0] addr, output int way);
      logic [DIR_BITS-1:0] dir;
      way = -1;
      if (!dir_lookup(addr[47:6], way, dir)) begin
        csr_fail(addr, "line to retire is not present");
        return;
      end
      @(negedge clk);
      csr_flip_tag(csr_bank(addr), csr_set(addr), way * tag_word_bits + 1);
      csr_flip_tag(csr_bank(addr), csr_set(addr), way * tag_word_bits + 2);
    endtask

    static task automatic test_part_retire();
      logic [47:0] lines[16];
      int broken[16];
      int way;
      logic [DIR_BITS-1:0] dir;
      longint fatal_count;

      csr_write("PREF_CTRL", 32'h0);
      csr_write("IRQ_ENABLE", 32'h1 << CSR_IRQ_FATAL);
      csr_clear_counters();

      // one way of a set out of use
      for (int index = 0; index < 16; index++) begin
        lines[index] = csr_address(0, 20);
        push(0, CMD_LOAD, lines[index]);
        push(0, CMD_EVICT, lines[index]);
      end
      wait_idle(20);
      csr_part_break_tag(lines[0], broken[0]);
      push(1, CMD_LOAD, lines[0]);
      wait_idle(20);
      push(1, CMD_EVICT, lines[0]);
      wait_idle(20);
      // the broken word may be read again by later lookups, so the count is at least one
      csr_counter(0, CSR_EV_TAG_FATAL, fatal_count);
      if (fatal_count == 0) csr_fail(lines[0], "uncorrectable tag word not counted");
      csr_expect_log(CSR_LOG_FATAL, 0, broken[0], 0, lines[0], 1'b0, 20 % SETS, -1,
                     "uncorrectable tag word");
      csr_expect("IRQ_STATUS", 32'h1 << CSR_IRQ_FATAL, 32'h6F, "uncorrectable tag word");
      csr_check_irq("uncorrectable tag word");
      for (int round = 0; round < 40; round++) begin
        logic [47:0] fresh;
        fresh = csr_address(0, 20);
        push(2 + round % 4, CMD_LOAD, fresh);
        wait_idle(16);
        if (dir_lookup(fresh[47:6], way, dir) && way == broken[0])
          csr_fail(fresh, $sformatf("line allocated in way %0d, out of use", way));
        push(2 + round % 4, CMD_EVICT, fresh);
      end
      wait_idle(20);
      csr_write("ERR_LOG", 32'h1);
      csr_clear_status(32'h7F);

      // both ways of class 0 out of use: its misses go to the ways in service
      if (PART_EN != 0) begin
        csr_part_program(16'h0003, 16'h0, 16'h0, 16'h0);
        for (int index = 0; index < 4; index++) begin
          lines[index] = csr_address(1, 21);
          push(1, CMD_LOAD, lines[index]);
          push(1, CMD_EVICT, lines[index]);
        end
        wait_idle(20);
        for (int index = 0; index < 4; index++) begin
          if (!dir_lookup(lines[index][47:6], way, dir)) continue;
          if (way < 2) csr_part_break_tag(lines[index], broken[index]);
        end
        push(6, CMD_LOAD, csr_address(1, 21));
        wait_idle(20);
        for (int round = 0; round < 6; round++) begin
          logic [47:0] fresh;
          fresh = csr_address(1, 21);
          push(0, CMD_LOAD, fresh);
          wait_idle(16);
          if (!dir_lookup(fresh[47:6], way, dir))
            csr_fail(fresh, "class with every allowed way out of use did not allocate");
          else if (way < 2)
            csr_fail(fresh, $sformatf("line allocated in way %0d, out of use", way));
          push(0, CMD_EVICT, fresh);
          wait_idle(8);
        end
        csr_part_program(16'h0, 16'h0, 16'h0, 16'h0);
        csr_write("ERR_LOG", 32'h1);
        csr_clear_status(32'h7F);
      end

      // every tag word of a set broken: one way stays in service
      for (int index = 0; index < 16; index++) begin
        lines[index] = csr_address(2, 22);
        push(2, CMD_LOAD, lines[index]);
        push(2, CMD_EVICT, lines[index]);
      end
      wait_idle(20);
      for (int index = 0; index < 16; index++) csr_part_break_tag(lines[index], broken[index]);
      begin
        int last_way;
        last_way = -1;
        for (int round = 0; round < 6; round++) begin
          logic [47:0] fresh;
          longint since;
          fresh = csr_address(2, 22);
          since = cycle_count;
          push(3, CMD_LOAD, fresh);
          csr_wait_grant(3, fresh[47:6], since);
          if (!dir_lookup(fresh[47:6], way, dir))
            csr_fail(fresh, "set with every tag word broken took no line");
          else if (round > 0 && last_way >= 0 && way != last_way)
            csr_fail(fresh, $sformatf("lines allocated in ways %0d and %0d of a set with one way left",
                                      last_way, way));
          else last_way = way;
          push(3, CMD_EVICT, fresh);
          wait_idle(8);
        end
      end
      csr_counter(2, CSR_EV_TAG_FATAL, fatal_count);
      if (fatal_count == 0) csr_fail(0, "no uncorrectable tag error counted in bank 2");
      csr_write("ERR_LOG", 32'h1);
      csr_clear_status(32'h7F);
      csr_write("IRQ_ENABLE", 32'h0);
    endtask

    // event counters

    static task automatic csr_compare_counters(input bit with_park, input string what);
      for (int bank = 0; bank < BANKS; bank++)
        for (int index = 0; index < CSR_EVENTS; index++) begin
          longint value;
          csr_counter(bank, index, value);
          $display("COUNTER bank %0d event %2d: %0d, testbench %0d", bank, index, value,
                   csr_seen[bank][index]);
          if (index == CSR_EV_PARK && !with_park) continue;
          if (value != csr_seen[bank][index])
            csr_fail(0, $sformatf("%s: counter %0d of bank %0d is %0d, the testbench counted %0d",
                                  what, index, bank, value, csr_seen[bank][index]));
        end
    endtask

    static task automatic test_csr_counters();
      logic [47:0] lines[16];
      csr_write("PREF_CTRL", 32'h0);
      wait_idle(20);

      // no line shared: misses, hits, upgrades, evictions, no parking
      csr_clear_counters();
      for (int index = 0; index < 16; index++) begin
        int core;
        core = index % CORES;
        lines[index] = csr_address(index % BANKS, 30 + index);
        push(core, CMD_LOAD, lines[index]);
        push(core, CMD_EVICT, lines[index]);
        push(core, CMD_LOAD, lines[index]);
        push(core, CMD_STORE, {lines[index][47:6], 3'd1, 3'd0});
        push(core, CMD_EVICT, lines[index]);
        push(core, CMD_READ_UNCACHED, lines[index]);
      end
      wait_idle(32);
      csr_compare_counters(1'b1, "requests of one core per line");

      // sharing, snoops, uncached requests and atomics
      csr_clear_counters();
      for (int index = 0; index < 16; index++) begin
        push(index % CORES, CMD_LOAD, lines[index]);
        push((index + 1) % CORES, CMD_LOAD, lines[index]);
      end
      wait_idle(32);
      for (int index = 0; index < 16; index++) push((index + 2) % CORES, CMD_STORE, lines[index]);
      wait_idle(32);
      for (int index = 0; index < 16; index++) push((index + 3) % CORES, CMD_READ_UNCACHED, lines[index]);
      wait_idle(32);
      for (int index = 0; index < 8; index++) begin
        push_write(index, csr_address(index % BANKS, 50 + index), 64'h0000_0000_FFFF_00FF, 1'b1);
        push_atomic(index, {csr_address((index + 1) % BANKS, 60 + index)}, AMO_ADD, 1'b1, 64'h3);
      end
      wait_idle(32);
      for (int core = 0; core < CORES; core++) push(core, CMD_FLUSH, '0);
      wait_idle(32);

      // dirty victims, and victims held by L1s
      for (int round = 0; round < 40; round++) begin
        logic [47:0] addr;
        addr = csr_address(round / 20, 70);
        push(round % CORES, CMD_STORE, addr);
        push(round % CORES, CMD_EVICT, addr);
      end
      wait_idle(32);
      for (int round = 0; round < 16; round++) push(round % CORES, CMD_LOAD, csr_address(2, 71));
      wait_idle(32);
      push(0, CMD_LOAD, csr_address(2, 71));
      push(1, CMD_LOAD, csr_address(2, 71));
      wait_idle(32);
      for (int core = 0; core < CORES; core++) push(core, CMD_FLUSH, '0);
      wait_idle(32);

      // one error of each correctable kind and one uncorrectable data word
      begin
        logic [47:0] data_line;
        logic [47:0] double_line;
        logic [47:0] tag_line;
        logic [47:0] state_line;
        int way;
        logic [DIR_BITS-1:0] dir;
        data_line = csr_address(0, 80);
        double_line = csr_address(1, 80);
        tag_line = csr_address(2, 80);
        state_line = csr_address(3, 80);
        push(4, CMD_STORE, data_line);
        push(4, CMD_EVICT, data_line);
        push(4, CMD_LOAD, tag_line);
        push(4, CMD_EVICT, tag_line);
        push(4, CMD_LOAD, state_line);
        push(4, CMD_EVICT, state_line);
        wait_idle(20);
        csr_double_error(double_line, 0, 6, way);
        @(negedge clk);
        csr_flip_data(data_line, 0, 1, 7);
        csr_flip_data(data_line, 1, 4, 30);
        if (dir_lookup(tag_line[47:6], way, dir))
          csr_flip_tag(2, csr_set(tag_line), way * tag_word_bits + 3);
        if (dir_lookup(state_line[47:6], way, dir))
          csr_flip_state(3, csr_set(state_line), way * state_word_bits + 1);
        csr_seen[0][CSR_EV_DATA_CORRECTED] += 2;
        csr_seen[1][CSR_EV_DATA_UNCORRECTABLE] += 1;
        csr_seen[2][CSR_EV_TAG_CORRECTED] += 1;
        csr_seen[3][CSR_EV_STATE_CORRECTED] += 1;
        push(5, CMD_LOAD, data_line);
        push(5, CMD_LOAD, double_line);
        push(5, CMD_LOAD, tag_line);
        push(5, CMD_LOAD, state_line);
        wait_idle(32);
        push(5, CMD_FLUSH, '0);
        wait_idle(32);
      end
      csr_compare_counters(1'b0, "directed mix");
      csr_write("ERR_LOG", 32'h1);
      csr_clear_status(32'h7F);

      // clear, then read one counter's halves around another's
      csr_clear_counters();
      for (int bank = 0; bank < BANKS; bank++)
        for (int index = 0; index < CSR_EVENTS; index++) csr_expect_counter(bank, index, 0, "after clear");
    endtask

  endclass

  `TB_TEST(csr_regs, csr_tests::test_csr_regs())
  `TB_TEST(csr_init, csr_tests::test_csr_init())
  `TB_TEST(csr_counters, csr_tests::test_csr_counters())
  `TB_TEST(csr_err_log, csr_tests::test_csr_err_log())
  `TB_TEST(maint_idle, csr_tests::test_maint_idle())
  `TB_TEST(maint_traffic, csr_tests::test_maint_traffic())
  `TB_TEST(flush_idle, csr_tests::test_flush_idle())
  `TB_TEST(flush_traffic, csr_tests::test_flush_traffic())
  `TB_TEST(flush_reset, csr_tests::test_flush_reset())
  `TB_TEST(flush_io_traffic, csr_tests::test_flush_io_traffic())
  `TB_TEST(scrub_errors, csr_tests::test_scrub_errors())
  `TB_TEST(scrub_rate, csr_tests::test_scrub_rate())
  `TB_TEST(scrub_fatal, csr_tests::test_scrub_fatal())
  `TB_TEST(part_classes, csr_tests::test_part_classes())
  `TB_TEST(part_retire, csr_tests::test_part_retire())
