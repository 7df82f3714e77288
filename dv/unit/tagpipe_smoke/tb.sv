module tb;

  localparam SETS = 512;
  localparam SW = 9;
  localparam TAG_W = 40 - SW;
  localparam TAG_CODE_W = TAG_W + 1 + 7;
  localparam STATE_CODE_W = 21;

  localparam [3:0] RS = 4'd0, RU = 4'd1, UPG = 4'd2, EVC = 4'd3, EVD = 4'd4;
  localparam [3:0] RUNC = 4'd5, WU = 4'd6, AMO = 4'd7;
  localparam [1:0] ST_I = 2'd0, ST_S = 2'd1, ST_E = 2'd2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // bank ports
  logic xb_req_valid = 0, xb_req_poison = 0, xb_req_last = 0;
  logic [61:0] xb_req_hdr = '0;
  logic [255:0] xb_req_data = '0;
  logic [31:0] xb_req_mask = '0;
  logic xb_evict_valid = 0, xb_evict_poison = 0, xb_evict_last = 0;
  logic [61:0] xb_evict_hdr = '0;
  logic [255:0] xb_evict_data = '0;
  logic [8:0] bk_req_credit;
  logic [7:0] bk_evict_credit;
  logic [8:0] xb_gntd_credit = '0, xb_gntn_credit = '0;
  logic bk_gntn_valid;
  logic [52:0] bk_gntn_hdr;
  logic [17:0] cfg_class_of_src = '0;
  logic [63:0] cfg_way_mask = '0;
  logic tp_err_valid;
  logic [3:0] tp_err_kind, tp_err_way;
  logic [47:0] tp_err_addr;
  logic [7:0] tp_err_syndrome;

  // arrays
  logic tp_dir_ren_t0, tp_dir_wen, dir_init_done;
  logic [SW-1:0] tp_dir_raddr_t0, tp_dir_waddr;
  logic [16*TAG_CODE_W-1:0] dir_tag_code_t1;
  logic [16*STATE_CODE_W-1:0] dir_state_code_t1;
  logic [15:0] dir_oos_t1, tp_dir_tag_wmask, tp_dir_state_wmask, tp_dir_oos_wmask, tp_dir_oos_wdata;
  logic [16*(TAG_W+1)-1:0] tp_dir_tag_wdata;
  logic [16*15-1:0] tp_dir_state_wdata;

  // miss entries
  logic [41:0] tp_cam_line_t2;
  logic [SW-1:0] tp_cam_set_t2;
  logic ms_cam_hit_t2, ms_cam_victim_t2, ms_cam_mergeable_t2, ms_maint_free;
  logic [5:0] ms_cam_idx_t2, ms_free_count, ms_alloc_idx;
  logic [15:0] ms_set_ways_t2;
  logic tp_alloc_valid_t3, tp_alloc_gnt_data_t3, tp_alloc_gnt_t3, tp_alloc_credit_t3;
  logic tp_alloc_snp_opcode_t3, tp_alloc_victim_t3, tp_alloc_wb_t3;
  logic [1:0] tp_alloc_kind_t3, tp_alloc_gnt_state_t3;
  logic [41:0] tp_alloc_line_t3, tp_alloc_victim_line_t3;
  logic [SW-1:0] tp_alloc_set_t3;
  logic [3:0] tp_alloc_way_t3, tp_alloc_src_t3, tp_alloc_opcode_t3, tp_alloc_wb_idx_t3;
  logic [14:0] tp_alloc_dir_t3, tp_alloc_victim_dir_t3;
  logic [7:0] tp_alloc_snp_targets_t3;
  logic tp_merge_valid_t3;
  logic [5:0] tp_merge_idx_t3;
  logic ms_retire_valid;
  logic [5:0] ms_retire_idx;
  logic [SW-1:0] ms_retire_set;
  logic ms_cmp_valid, tp_cmp_ready, ms_cmp_tag_we, ms_cmp_tag_valid;
  logic [5:0] ms_cmp_idx;
  logic [SW-1:0] ms_cmp_set;
  logic [3:0] ms_cmp_way;
  logic [41:0] ms_cmp_line;
  logic [14:0] ms_cmp_dir;
  logic tp_cmp_done_valid;
  logic [5:0] tp_cmp_done_idx;
  logic [8:0] tp_gntd_avail, tp_gntn_avail;
  logic ms_gntd_take, ms_gntn_valid, tp_gntn_ready;
  logic [3:0] ms_gntd_dest;
  logic [52:0] ms_gntn_hdr;
  logic tp_gnt_issue_valid_t4;
  logic [3:0] tp_gnt_issue_dest_t4;
  logic mg_valid;
  logic [52:0] mg_hdr;
  int latency = 12;

  // data and writeback
  logic tp_dreq_valid_t4, tp_dreq_amo_size_t4;
  logic [1:0] tp_dreq_op_t4, tp_dreq_poison_t4;
  logic [SW-1:0] tp_dreq_set_t4;
  logic [3:0] tp_dreq_way_t4, tp_dreq_wb_idx_t4, tp_dreq_amo_op_t4;
  logic [511:0] tp_dreq_data_t4;
  logic [63:0] tp_dreq_mask_t4;
  logic [52:0] tp_dreq_gnt_hdr_t4;
  logic [5:0] tp_dreq_amo_offset_t4;
  logic dt_hold = 1'b0;
  logic [7:0] sn_block_src = 8'd0;
  logic mm_wb_avail, mm_wb_freed = 1'b0;
  logic [3:0] mm_wb_free_idx;
  logic tp_wb_alloc_t3, tp_wb_array_t3, tp_wb_wait_t3;
  logic [41:0] tp_wb_line_t3;

  yl2_tagpipe #(.SETS(SETS)) u_tagpipe (.*);
  yl2_dir #(.SETS(SETS)) u_dir (.*);
  mshr_standin #(.SETS(SETS)) u_ms (.*);

  // writeback entries
  int wb_timer[16];
  always_comb begin
    mm_wb_avail = 1'b0;
    mm_wb_free_idx = 4'd0;
    for (int i = 15; i >= 0; i--) begin
      if (wb_timer[i] == 0) begin
        mm_wb_avail = 1'b1;
        mm_wb_free_idx = 4'(i);
      end
    end
  end
  always @(posedge clk) begin
    bit freed = 0;
    for (int i = 0; i < 16; i++) begin
      if (wb_timer[i] > 1) wb_timer[i] <= wb_timer[i] - 1;
      else if (wb_timer[i] == 1 && !freed) begin
        wb_timer[i] <= 0;
        freed = 1;
      end
    end
    if (tp_wb_alloc_t3) wb_timer[mm_wb_free_idx] <= 20;
    mm_wb_freed <= freed;
  end

  // grant log
  typedef struct {
    bit [3:0]  dest;
    bit [1:0]  state;
    bit [3:0]  opcode;
    bit [41:0] line;
    bit        data;
    bit        error;
  } grant_t;
  grant_t grants[$];

  typedef struct {
    bit [1:0]  kind;
    bit [41:0] line;
    bit [7:0]  targets;
    bit        snoop;
    bit [1:0]  state;
    bit        data;
    bit        gnt;
    bit        victim;
    bit [41:0] victim_line;
    bit        wb;
    bit [3:0]  way;
  } alloc_t;
  alloc_t allocs[$];

  typedef struct {
    bit [1:0] op;
    bit [SW-1:0] set;
    bit [3:0] way;
  } dreq_t;
  dreq_t dreqs[$];

  function automatic grant_t decode_grant(input bit [52:0] hdr, input bit data);
    grant_t g;
    g.dest = hdr[52:49];
    g.error = hdr[48];
    g.state = hdr[47:46];
    g.opcode = hdr[45:42];
    g.line = hdr[41:0];
    g.data = data;
    return g;
  endfunction

  // destinations give grant credits back a few cycles after each grant
  int pend_data[9];
  int pend_dataless[9];
  bit block_data[9];

  always @(posedge clk) begin
    if (rst_n) begin
      if (tp_dreq_valid_t4 && (tp_dreq_op_t4 == 2'd0 || tp_dreq_op_t4 == 2'd3)) begin
        grants.push_back(decode_grant(tp_dreq_gnt_hdr_t4, 1'b1));
        pend_data[tp_dreq_gnt_hdr_t4[52:49]]++;
      end
      if (mg_valid) begin
        grants.push_back(decode_grant(mg_hdr, 1'b1));
        pend_data[mg_hdr[52:49]]++;
      end
      if (bk_gntn_valid) begin
        grants.push_back(decode_grant(bk_gntn_hdr, 1'b0));
        pend_dataless[bk_gntn_hdr[52:49]]++;
      end
      if (tp_dreq_valid_t4) dreqs.push_back('{tp_dreq_op_t4, tp_dreq_set_t4, tp_dreq_way_t4});
      if (tp_alloc_valid_t3) begin
        allocs.push_back('{tp_alloc_kind_t3, tp_alloc_line_t3, tp_alloc_snp_targets_t3,
                           tp_alloc_snp_opcode_t3, tp_alloc_gnt_state_t3, tp_alloc_gnt_data_t3,
                           tp_alloc_gnt_t3, tp_alloc_victim_t3, tp_alloc_victim_line_t3,
                           tp_alloc_wb_t3, tp_alloc_way_t3});
      end
    end
  end

  always @(negedge clk) begin
    for (int d = 0; d < 9; d++) begin
      xb_gntd_credit[d] <= 1'b0;
      xb_gntn_credit[d] <= 1'b0;
      if (pend_data[d] > 0 && !block_data[d]) begin
        xb_gntd_credit[d] <= 1'b1;
        pend_data[d]--;
      end
      if (pend_dataless[d] > 0) begin
        xb_gntn_credit[d] <= 1'b1;
        pend_dataless[d]--;
      end
    end
  end

  // input credits held by the sources
  int req_credits[9];
  int evict_credits[8];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < 9; s++) if (bk_req_credit[s]) req_credits[s]++;
      for (int c = 0; c < 8; c++) if (bk_evict_credit[c]) evict_credits[c]++;
    end
  end

  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL: %s (cycle %0t)", what, $time);
    end
  endtask

  function automatic bit [47:0] address(input int tag, input int set);
    return {TAG_W'(tag), SW'(set), 2'b00, 6'b000000};
  endfunction

  function automatic bit [41:0] line_of(input bit [47:0] addr);
    return addr[47:6];
  endfunction

  // lane drivers, one beat per cycle, a message starts only with an input credit
  typedef struct {
    bit [61:0]  hdr;
    bit [255:0] data;
    bit [31:0]  mask;
    bit         last;
    bit         first;
  } beat_t;
  beat_t req_beats[$];
  beat_t evict_beats[$];

  always @(negedge clk) begin
    bit [3:0] source;
    xb_req_valid <= 1'b0;
    if (req_beats.size() > 0) begin
      source = req_beats[0].hdr[61:58];
      if (!req_beats[0].first || req_credits[source] > 0) begin
        if (req_beats[0].first) req_credits[source]--;
        xb_req_valid <= 1'b1;
        xb_req_hdr <= req_beats[0].hdr;
        xb_req_data <= req_beats[0].data;
        xb_req_mask <= req_beats[0].mask;
        xb_req_last <= req_beats[0].last;
        void'(req_beats.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    bit [2:0] core;
    xb_evict_valid <= 1'b0;
    if (evict_beats.size() > 0) begin
      core = evict_beats[0].hdr[60:58];
      if (!evict_beats[0].first || evict_credits[core] > 0) begin
        if (evict_beats[0].first) evict_credits[core]--;
        xb_evict_valid <= 1'b1;
        xb_evict_hdr <= evict_beats[0].hdr;
        xb_evict_data <= evict_beats[0].data;
        xb_evict_last <= evict_beats[0].last;
        void'(evict_beats.pop_front());
      end
    end
  end

  task automatic send_req(input bit [3:0] source, input bit [3:0] opcode, input bit [47:0] addr,
                          input int beats = 1, input bit [255:0] data = '0,
                          input bit [31:0] mask = '1);
    for (int b = 0; b < beats; b++) begin
      req_beats.push_back('{{source, beats == 2, 1'b0, 4'd0, opcode, addr}, data, mask,
                           b == beats - 1, b == 0});
    end
    @(negedge clk);
  endtask

  task automatic send_evict(input bit [2:0] core, input bit [3:0] opcode, input bit [47:0] addr);
    int beats = (opcode == EVD) ? 2 : 1;
    for (int b = 0; b < beats; b++) begin
      evict_beats.push_back('{{1'b0, core, 1'b0, 1'b0, 4'd0, opcode, addr}, {8{32'(b + 1)}}, '1,
                             b == beats - 1, b == 0});
    end
    @(negedge clk);
  endtask

  task automatic expect_grant(input bit [3:0] dest, input bit [41:0] line, input bit [1:0] state,
                              input bit data, input string what, input int timeout = 400);
    bit found = 0;
    for (int t = 0; t < timeout && !found; t++) begin
      foreach (grants[i]) begin
        if (!found && grants[i].dest == dest && grants[i].line == line) begin
          check(grants[i].state == state && grants[i].data == data && !grants[i].error,
                $sformatf("%s: grant state %0d data %0b, expected %0d %0b", what, grants[i].state,
                          grants[i].data, state, data));
          grants.delete(i);
          found = 1;
        end
      end
      if (!found) @(posedge clk);
    end
    check(found, {what, ": no grant"});
  endtask

  task automatic expect_alloc(input bit [1:0] kind, input bit [41:0] line, input bit [7:0] targets,
                              input bit snoop, input bit [1:0] state, input bit data,
                              input bit gnt, input string what);
    bit found = 0;
    for (int t = 0; t < 200 && !found; t++) begin
      foreach (allocs[i]) begin
        if (!found && allocs[i].line == line) begin
          check(allocs[i].kind == kind, $sformatf("%s: kind %0d", what, allocs[i].kind));
          if (kind == 2'd2) begin
            check(allocs[i].targets == targets && allocs[i].snoop == snoop,
                  $sformatf("%s: snoop %0b to %02h", what, allocs[i].snoop, allocs[i].targets));
          end
          check(allocs[i].gnt == gnt && (!gnt || (allocs[i].state == state && allocs[i].data == data)),
                $sformatf("%s: entry grant %0b state %0d data %0b", what, allocs[i].gnt,
                          allocs[i].state, allocs[i].data));
          allocs.delete(i);
          found = 1;
        end
      end
      if (!found) @(posedge clk);
    end
    check(found, {what, ": no allocation"});
  endtask

  // back door reads
  function automatic int find_way(input bit [47:0] addr);
    bit [SW-1:0] set = addr[8+:SW];
    logic [16*TAG_CODE_W-1:0] row = u_dir.u_tag_ram.mem[set];
    for (int w = 0; w < 16; w++) begin
      if (row[w*TAG_CODE_W+:TAG_W+1] == {1'b1, addr[47-:TAG_W]}) return w;
    end
    return -1;
  endfunction

  function automatic bit [14:0] dir_word(input bit [47:0] addr, input int way);
    logic [16*STATE_CODE_W-1:0] row = u_dir.u_state_ram.mem[addr[8+:SW]];
    return row[way*STATE_CODE_W+:15];
  endfunction

  task automatic expect_dir(input bit [47:0] addr, input bit owner_valid, input bit [2:0] owner,
                            input bit [7:0] sharers, input bit dirty, input string what);
    int way;
    bit [14:0] word;
    repeat (20) @(posedge clk);
    way = find_way(addr);
    check(way >= 0, {what, ": line not present"});
    if (way >= 0) begin
      word = dir_word(addr, way);
      check(word[14] == owner_valid && (!owner_valid || word[13:11] == owner) &&
            word[10:3] == sharers && word[2] == dirty,
            $sformatf("%s: directory ov %0b owner %0d sharers %02h dirty %0b", what, word[14],
                      word[13:11], word[10:3], word[2]));
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  int init_cycles;
  bit [47:0] a, b;
  int saw_error;

  bit [3:0] last_error_kind;
  always @(posedge clk) begin
    if (rst_n && tp_err_valid) begin
      saw_error++;
      last_error_kind <= tp_err_kind;
    end
  end

  initial begin
    foreach (wb_timer[i]) wb_timer[i] = 0;
    foreach (pend_data[i]) begin
      pend_data[i] = 0;
      pend_dataless[i] = 0;
      block_data[i] = 0;
    end
    for (int s = 0; s < 9; s++) req_credits[s] = 4;
    for (int c = 0; c < 8; c++) evict_credits[c] = 2;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;

    // initialization walk
    init_cycles = 0;
    while (!dir_init_done) begin
      @(negedge clk);
      init_cycles++;
    end
    check(init_cycles == SETS, $sformatf("walk took %0d cycles", init_cycles));
    @(negedge clk);

    // miss, then a read of the owned line
    a = address(1, 5);
    send_req(0, RS, a);
    expect_alloc(2'd0, line_of(a), 8'h00, 0, ST_E, 1, 1, "ReadShared miss");
    expect_grant(0, line_of(a), ST_E, 1, "ReadShared miss");
    expect_dir(a, 1, 0, 8'h01, 0, "after first fill");

    send_req(1, RS, a);
    expect_alloc(2'd2, line_of(a), 8'h01, 1, ST_S, 1, 1, "ReadShared against an owner");
    expect_grant(1, line_of(a), ST_S, 1, "ReadShared against an owner");
    expect_dir(a, 0, 0, 8'h03, 0, "after downgrade");

    send_req(2, RS, a);
    expect_grant(2, line_of(a), ST_S, 1, "ReadShared hit with sharers");
    check(allocs.size() == 0, "shared hit allocates nothing");
    expect_dir(a, 0, 0, 8'h07, 0, "after shared hit");

    // eviction and upgrade
    send_evict(2, EVC, a);
    expect_grant(2, line_of(a), ST_I, 0, "EvictClean");
    expect_dir(a, 0, 0, 8'h03, 0, "after eviction");

    send_req(3, RU, a);
    expect_alloc(2'd2, line_of(a), 8'h03, 0, ST_E, 1, 1, "ReadUnique against sharers");
    expect_grant(3, line_of(a), ST_E, 1, "ReadUnique against sharers");
    expect_dir(a, 1, 3, 8'h08, 0, "after ReadUnique");

    send_req(1, UPG, a);
    expect_alloc(2'd2, line_of(a), 8'h08, 0, ST_E, 1, 1, "Upgrade without a copy");
    expect_grant(1, line_of(a), ST_E, 1, "Upgrade without a copy");
    expect_dir(a, 1, 1, 8'h02, 0, "after Upgrade");

    send_evict(1, EVD, a);
    expect_grant(1, line_of(a), ST_I, 0, "EvictDirty from the owner");
    expect_dir(a, 0, 0, 8'h00, 1, "after EvictDirty");
    check(dreqs.size() > 0 && dreqs[$].op == 2'd2, "EvictDirty writes the array");

    // uncached write against a sharer
    send_req(4, RS, a);
    expect_grant(4, line_of(a), ST_E, 1, "ReadShared on an unheld dirty line");
    send_req(8, WU, a, 2, '1, 32'h0000_ffff);
    expect_alloc(2'd2, line_of(a), 8'h10, 0, ST_I, 0, 0, "WriteUncached against an owner");
    expect_grant(8, line_of(a), ST_I, 0, "WriteUncached after the snoop");
    expect_dir(a, 0, 0, 8'h00, 1, "after WriteUncached");

    // two cores miss on one line in consecutive cycles
    b = address(2, 7);
    allocs.delete();
    req_beats.push_back('{{4'd5, 1'b0, 1'b0, 4'd0, RS, b}, '0, '1, 1'b1, 1'b1});
    send_req(6, RS, b);
    expect_alloc(2'd0, line_of(b), 8'h00, 0, ST_E, 1, 1, "first of two misses");
    expect_grant(5, line_of(b), ST_E, 1, "first of two misses");
    expect_alloc(2'd2, line_of(b), 8'h20, 1, ST_S, 1, 1, "second of two misses");
    expect_grant(6, line_of(b), ST_S, 1, "second of two misses");
    check(allocs.size() == 0, "no second miss entry for one line");

    // correctable tag error
    begin
      int way;
      logic [16*TAG_CODE_W-1:0] row;
      bit [TAG_CODE_W-1:0] good;
      way = find_way(a);
      row = u_dir.u_tag_ram.mem[a[8+:SW]];
      good = row[way*TAG_CODE_W+:TAG_CODE_W];
      row[way*TAG_CODE_W+3] = ~row[way*TAG_CODE_W+3];
      u_dir.u_tag_ram.mem[a[8+:SW]] = row;
      saw_error = 0;
      send_req(7, RS, a);
      expect_grant(7, line_of(a), ST_E, 1, "ReadShared after a tag error");
      check(saw_error == 1, $sformatf("%0d error reports", saw_error));
      row = u_dir.u_tag_ram.mem[a[8+:SW]];
      check(row[way*TAG_CODE_W+:TAG_CODE_W] == good, "corrected tag written back");
    end

    // uncorrectable tag: the way leaves service and the request misses
    begin
      int way;
      logic [16*TAG_CODE_W-1:0] row;
      way = find_way(b);
      row = u_dir.u_tag_ram.mem[b[8+:SW]];
      row[way*TAG_CODE_W+1] = ~row[way*TAG_CODE_W+1];
      row[way*TAG_CODE_W+2] = ~row[way*TAG_CODE_W+2];
      u_dir.u_tag_ram.mem[b[8+:SW]] = row;
      saw_error = 0;
      allocs.delete();
      send_req(7, RS, b);
      expect_alloc(2'd0, line_of(b), 8'h00, 0, ST_E, 1, 1, "miss after an uncorrectable tag");
      expect_grant(7, line_of(b), ST_E, 1, "miss after an uncorrectable tag");
      check(saw_error == 1 && last_error_kind == 4'd3,
            $sformatf("%0d error reports, kind %0d", saw_error, last_error_kind));
      check(u_dir.u_oos_ram.mem[b[8+:SW]][way] == 1'b1, "way taken out of service");
      check(find_way(b) != way, "line refilled in another way");
    end

    // grant credits: a blocked destination gets at most four grants
    block_data[7] = 1;
    for (int i = 0; i < 6; i++) send_req(7, RS, address(10 + i, 20 + i));
    idle(300);
    begin
      int count = 0;
      foreach (grants[i]) if (grants[i].dest == 7) count++;
      check(count == 4, $sformatf("%0d grants to a destination with four credits", count));
    end
    block_data[7] = 0;
    for (int i = 0; i < 6; i++) expect_grant(7, line_of(address(10 + i, 20 + i)), ST_E, 1, "credit wait");

    // data array hold
    dt_hold <= 1'b1;
    send_req(0, RS, address(10, 20));
    idle(30);
    check(grants.size() == 0, "no lookup while the data array holds");
    dt_hold <= 1'b0;
    expect_grant(0, line_of(address(10, 20)), ST_S, 1, "after hold");

    // a full set evicts an owned line through a writeback entry and ages the set
    for (int i = 0; i < 16; i++) send_req(0, RS, address(100 + i, 30));
    for (int i = 0; i < 16; i++) expect_grant(0, line_of(address(100 + i, 30)), ST_E, 1, "set fill");
    allocs.delete();
    begin
      bit wb_seen = 0;
      fork
        begin
          for (int t = 0; t < 200 && !wb_seen; t++) begin
            @(posedge clk);
            if (tp_wb_alloc_t3) begin
              wb_seen = 1;
              check(tp_wb_line_t3 == line_of(address(100, 30)) && !tp_wb_array_t3 && tp_wb_wait_t3,
                    "writeback entry for an owned clean victim");
            end
          end
        end
        send_req(1, RS, address(200, 30));
      join
      check(wb_seen, "writeback entry reserved");
      @(negedge clk);
    end
    check(allocs.size() == 1 && allocs[0].victim && allocs[0].wb && allocs[0].way == 4'd0 &&
          allocs[0].victim_line == line_of(address(100, 30)),
          $sformatf("victim choice in a full set: %0d allocations, victim %0b way %0d line %h wb %0b",
                    allocs.size(), allocs[0].victim, allocs[0].way, allocs[0].victim_line,
                    allocs[0].wb));
    expect_grant(1, line_of(address(200, 30)), ST_E, 1, "miss with a victim");
    repeat (20) @(posedge clk);
    check(dir_word(address(101, 30), 1) [1:0] == 2'd3, "set aged by the miss");
    check(dir_word(address(200, 30), 0) [1:0] == 2'd2, "new line inserted at 2");

    idle(100);
    check(grants.size() == 0, $sformatf("%0d unexpected grants", grants.size()));
    for (int s = 0; s < 9; s++) check(req_credits[s] == 4, $sformatf("source %0d credits", s));
    for (int c = 0; c < 8; c++) check(evict_credits[c] == 2, $sformatf("core %0d eviction credits", c));

    $display("tagpipe smoke: %0d checks, %0d failed", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL: watchdog");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
