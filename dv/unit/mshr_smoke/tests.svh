localparam logic [3:0] OPC_RS = 4'd0;
localparam logic [3:0] OPC_RU = 4'd1;
localparam logic [3:0] OPC_UPG = 4'd2;
localparam logic [3:0] OPC_RUC = 4'd5;
localparam logic [3:0] OPC_MAINT = 4'd9;
localparam logic [1:0] ST_I = 2'd0;
localparam logic [1:0] ST_S = 2'd1;
localparam logic [1:0] ST_E = 2'd2;

int worst_retire = 0;
int test_errors;

task automatic begin_test();
  clear_logs();
  test_errors = errors;
endtask

task automatic end_test(input string name);
  if (errors == test_errors) $display("PASS %s", name);
  else $display("FAIL %s", name);
endtask

// directory words compare with the owner field ignored when no owner is valid
task automatic check_dir(input logic [14:0] got, input logic [14:0] want, input string what);
  logic [14:0] mask;
  mask = want[14] ? 15'h7fff : 15'h47ff;
  check((got & mask) == (want & mask), $sformatf("%s: dir %h, expected %h", what, got, want));
endtask

task automatic check_grant(input gnt_t g, input logic [52:0] hdr, input logic [255:0] d0,
                           input logic [255:0] d1, input logic poison, input string what);
  check(g.hdr == hdr, $sformatf("%s: grant header %h, expected %h", what, g.hdr, hdr));
  check(g.data0 == d0 && g.data1 == d1, $sformatf("%s: grant data", what));
  check(g.poison0 == poison && g.poison1 == poison, $sformatf("%s: grant poison", what));
endtask

task automatic note_retire();
  int span;
  span = int'(retire_log[$].at) - int'(last_fill_at);
  if (span > worst_retire) worst_retire = span;
endtask

task automatic test_miss_forward();
  alloc_t a;
  int idx;
  logic [41:0] line = 42'h12_3456_7800;
  begin_test();
  a = blank_alloc();
  a.kind = 2'd0;
  a.line = line;
  a.set = 9'd5;
  a.way = 4'd3;
  a.src = 4'd2;
  a.opc = OPC_RS;
  a.gst = ST_E;
  a.gdat = 1'b1;
  a.gnt = 1'b1;
  alloc(a, idx);
  check(idx == 0, "first allocation takes entry 0");
  cam(line, 9'd5);
  check(ms_cam_hit_t2 && ms_cam_idx_t2 == 6'(idx) && !ms_cam_victim_t2, "cam finds the new line");
  check(ms_cam_mergeable_t2, "waiting miss is mergeable");
  check(ms_set_ways_t2 == 16'h0008, "fill way reserved");
  check(ms_free_count == 6'd31 && bk_mshr_busy == 6'd1, "free count after allocation");
  wait_retire(idx, 200);
  note_retire();
  check(rd_log.size() == 1 && rd_log[0].id == 5'(idx) && rd_log[0].line == line, "memory read");
  check(gntd_log.size() == 1, "one grant with data");
  if (gntd_log.size() == 1)
    check_grant(gntd_log[0], gnt_hdr(line, OPC_RS, ST_E, 4'd2), mem_beat(line, 0), mem_beat(line, 1
                ), 1'b0, "miss grant");
  check(array[{9'd5, 4'd3, 1'b0}] == {1'b0, mem_beat(line, 0
        )} && array[{9'd5, 4'd3, 1'b1}] == {1'b0, mem_beat(line, 1)}, "fill written");
  check(cmp_log.size() == 1, "one completion");
  if (cmp_log.size() == 1) begin
    check(
        cmp_log[0].set == 9'd5 && cmp_log[0].way == 4'd3 && cmp_log[0].tag_we &&
            cmp_log[0].tag_valid && cmp_log[0].line == line,
        "completion tag");
    check_dir(cmp_log[0].dir, dir_word(1'b1, 3'd2, 8'h04, 1'b0, 2'd2), "miss completion");
  end
  check(retire_log.size() == 1 && retire_log[0].set == 9'd5, "retire set");
  cam(line, 9'd5);
  check(!ms_cam_hit_t2 && ms_set_ways_t2 == 16'h0000, "cam clear after retirement");
  end_test("miss_forward");
endtask

task automatic test_miss_no_credit();
  alloc_t a;
  int idx;
  logic [41:0] line = 42'h00_0abc_0100;
  begin_test();
  gntd_hold[4] = 1'b1;
  a = blank_alloc();
  a.line = line;
  a.set = 9'd33;
  a.way = 4'd9;
  a.src = 4'd4;
  a.opc = OPC_RU;
  a.gst = ST_E;
  a.gdat = 1'b1;
  a.gnt = 1'b1;
  alloc(a, idx);
  repeat (mem_latency + 30) @(negedge clk);
  check(array.exists({9'd33, 4'd9, 1'b1}), "fill written without a credit");
  check(gntd_log.size() == 0 && retire_log.size() == 0,
        "no grant and no retirement without a credit");
  check(cmp_log.size() == 1, "completion does not wait for the grant");
  gntd_hold[4] = 1'b0;
  wait_retire(idx, 100);
  check(gntd_log.size() == 1, "grant read from the array");
  if (gntd_log.size() == 1)
    check_grant(gntd_log[0], gnt_hdr(line, OPC_RU, ST_E, 4'd4), mem_beat(line, 0), mem_beat(line, 1
                ), 1'b0, "array grant");
  end_test("miss_no_credit");
endtask

task automatic test_victim_owner();
  alloc_t a;
  int idx;
  logic [41:0] line = 42'h01_0000_2200;
  logic [41:0] vline = 42'h02_0000_2200;
  begin_test();
  resp_data[1] = 1'b1;
  a = blank_alloc();
  a.line = line;
  a.set = 9'd34;
  a.way = 4'd0;
  a.src = 4'd0;
  a.opc = OPC_RS;
  a.gst = ST_E;
  a.gdat = 1'b1;
  a.gnt = 1'b1;
  a.victim = 1'b1;
  a.vline = vline;
  a.vdir = dir_word(1'b1, 3'd1, 8'h02, 1'b0, 2'd3);
  a.wb = 1'b1;
  a.wbi = 4'd7;
  alloc(a, idx);
  cam(vline, 9'd34);
  check(ms_cam_hit_t2 && ms_cam_victim_t2 && ms_cam_idx_t2 == 6'(idx) && !ms_cam_mergeable_t2,
        "cam finds the victim line");
  wait_retire(idx, 300);
  resp_data[1] = 1'b0;
  check(snp_log.size() == 1, "one back-invalidation");
  if (snp_log.size() == 1) begin
    check(snp_log[0].targets == 8'h02 && snp_log[0].hdr == {1'b0, vline},
          "back-invalidation snoop");
    check(rd_log.size() == 1 && rd_log[0].at > snp_log[0].at + resp_delay,
          "read after the back-invalidation");
  end
  check(wb_log.size() == 2, "owner data to the writeback entry");
  if (wb_log.size() == 2)
    check(wb_log[0].idx == 4'd7 && !wb_log[0].beat && wb_log[0].data == core_beat(1, vline, 0
          ) && wb_log[1].idx == 4'd7 && wb_log[1].beat && wb_log[1].data == core_beat(1, vline, 1),
          "writeback beats");
  check(release_log.size() == 1 && release_log[0] == 4'd7, "writeback released");
  check(release_log.size() == 1 && rd_log.size() == 1 && release_at[0] <= rd_log[0].at,
        "release before read");
  check(sdata_writes == 0, "victim data kept out of the array");
  check(gntd_log.size() == 1, "grant after the fill");
  cam(vline, 9'd34);
  check(!ms_cam_hit_t2, "victim line clear after retirement");
  end_test("victim_owner");
endtask

task automatic test_victim_shared();
  alloc_t a;
  int idx;
  logic [41:0] line = 42'h01_0000_3300;
  logic [41:0] vline = 42'h05_0000_3300;
  begin_test();
  resp_state[3] = 1'b1;
  a = blank_alloc();
  a.line = line;
  a.set = 9'd51;
  a.way = 4'd15;
  a.src = 4'd7;
  a.opc = OPC_RU;
  a.gst = ST_E;
  a.gdat = 1'b1;
  a.gnt = 1'b1;
  a.victim = 1'b1;
  a.vline = vline;
  a.vdir = dir_word(1'b0, 3'd0, 8'h28, 1'b1, 2'd3);
  a.wb = 1'b1;
  a.wbi = 4'd3;
  alloc(a, idx);
  wait_retire(idx, 300);
  resp_state[3] = 1'b0;
  check(snp_log.size() == 1 && snp_log[0].targets == 8'h28 && snp_log[0].hdr == {1'b0, vline},
        "back-invalidation of both sharers");
  check(wb_log.size() == 0 && release_log.size() == 0,
        "no release for a victim no L1 may hold dirty");
  check(cmp_log.size() == 1 && cmp_log[0].line == line, "completion");
  end_test("victim_shared");
endtask

task automatic test_wb_without_snoop();
  alloc_t a;
  int idx;
  begin_test();
  a = blank_alloc();
  a.line = 42'h0f_0000_4400;
  a.set = 9'd68;
  a.way = 4'd2;
  a.src = 4'd1;
  a.opc = OPC_RS;
  a.gst = ST_E;
  a.gdat = 1'b1;
  a.gnt = 1'b1;
  a.victim = 1'b1;
  a.vline = 42'h0e_0000_4400;
  a.vdir = dir_word(1'b0, 3'd0, 8'h00, 1'b1, 2'd3);
  a.wb = 1'b1;
  a.wbi = 4'd11;
  alloc(a, idx);
  wait_retire(idx, 200);
  check(snp_log.size() == 0, "no snoop for an unshared victim");
  check(release_log.size() == 0 && rd_log.size() == 1, "read without a release");
  end_test("wb_without_snoop");
endtask

task automatic test_noalloc();
  alloc_t a;
  int idx;
  logic [41:0] line = 42'h07_7777_7700;
  begin_test();
  a = blank_alloc();
  a.kind = 2'd1;
  a.line = line;
  a.set = 9'd77;
  a.way = 4'd4;
  a.src = 4'd8;
  a.opc = OPC_RUC;
  a.gst = ST_I;
  a.gdat = 1'b1;
  a.gnt = 1'b1;
  a.credit = 1'b1;
  alloc(a, idx);
  cam(line, 9'd77);
  check(ms_cam_hit_t2 && !ms_cam_mergeable_t2 && ms_set_ways_t2 == 16'h0000,
        "uncached miss reserves no way");
  wait_retire(idx, 200);
  note_retire();
  check(!array.exists({9'd77, 4'd4, 1'b0}), "uncached fill not written");
  check(cmp_log.size() == 0, "no completion for an uncached miss");
  check(gntd_log.size() == 1, "uncached grant");
  if (gntd_log.size() == 1)
    check_grant(gntd_log[0], gnt_hdr(line, OPC_RUC, ST_I, 4'd8), mem_beat(line, 0), mem_beat(line, 1
                ), 1'b0, "uncached grant");
  end_test("noalloc");
endtask

task automatic test_trans_downgrade();
  alloc_t a;
  int idx;
  logic [41:0] line = 42'h09_0000_0900;
  begin_test();
  resp_state[3] = 1'b1;
  resp_data[3] = 1'b1;
  a = blank_alloc();
  a.kind = 2'd2;
  a.line = line;
  a.set = 9'd9;
  a.way = 4'd1;
  a.src = 4'd0;
  a.opc = OPC_RS;
  a.gst = ST_S;
  a.gdat = 1'b1;
  a.gnt = 1'b1;
  a.credit = 1'b1;
  a.dir = dir_word(1'b1, 3'd3, 8'h08, 1'b0, 2'd1);
  a.targets = 8'h08;
  a.sop = 1'b1;
  alloc(a, idx);
  cam(line, 9'd9);
  check(ms_cam_hit_t2 && !ms_cam_mergeable_t2 && ms_set_ways_t2 == 16'h0002,
        "transaction holds its way");
  wait_retire(idx, 200);
  resp_state[3] = 1'b0;
  resp_data[3]  = 1'b0;
  check(snp_log.size() == 1 && snp_log[0].targets == 8'h08 && snp_log[0].hdr == {1'b1, line},
        "downgrade snoop");
  check(array[{9'd9, 4'd1, 1'b1}] == {1'b0, core_beat(3, line, 1)}, "dirty data written");
  check(gntd_log.size() == 1, "grant forwarded from the snoop data");
  if (gntd_log.size() == 1)
    check_grant(gntd_log[0], gnt_hdr(line, OPC_RS, ST_S, 4'd0), core_beat(3, line, 0), core_beat(
                3, line, 1), 1'b0, "downgrade grant");
  check(cmp_log.size() == 1 && !cmp_log[0].tag_we, "state-only completion");
  if (cmp_log.size() == 1)
    check_dir(cmp_log[0].dir, dir_word(1'b0, 3'd0, 8'h09, 1'b1, 2'd0), "downgrade");
  repeat (10) @(negedge clk);
  check(u_snoop.sdata_count_q == 3'd4, "snoop data buffer returned");
  end_test("trans_downgrade");
endtask

task automatic test_trans_upgrade();
  alloc_t a;
  int idx;
  logic [41:0] line = 42'h0a_0000_0a00;
  begin_test();
  a = blank_alloc();
  a.kind = 2'd2;
  a.line = line;
  a.set = 9'd10;
  a.way = 4'd6;
  a.src = 4'd2;
  a.opc = OPC_UPG;
  a.gst = ST_E;
  a.gnt = 1'b1;
  a.credit = 1'b1;
  a.dir = dir_word(1'b0, 3'd0, 8'h34, 1'b1, 2'd2);
  a.targets = 8'h30;
  alloc(a, idx);
  wait_retire(idx, 200);
  check(snp_log.size() == 1 && snp_log[0].targets == 8'h30 && snp_log[0].hdr == {1'b0, line},
        "invalidations");
  check(gntn_log.size() == 1 && gntn_log[0] == gnt_hdr(line, OPC_UPG, ST_E, 4'd2),
        "dataless grant");
  check(gntd_log.size() == 0, "no data grant");
  if (cmp_log.size() == 1)
    check_dir(cmp_log[0].dir, dir_word(1'b1, 3'd2, 8'h04, 1'b1, 2'd0), "upgrade");
  else check(1'b0, "upgrade completion");
  end_test("trans_upgrade");
endtask

task automatic test_trans_clean_owner();
  alloc_t a;
  int idx;
  logic [41:0] line = 42'h0b_0000_0b00;
  begin_test();
  array[{9'd11, 4'd12, 1'b0}] = {1'b0, 256'h1111};
  array[{9'd11, 4'd12, 1'b1}] = {1'b1, 256'h2222};
  a = blank_alloc();
  a.kind = 2'd2;
  a.line = line;
  a.set = 9'd11;
  a.way = 4'd12;
  a.src = 4'd6;
  a.opc = OPC_RU;
  a.gst = ST_E;
  a.gdat = 1'b1;
  a.gnt = 1'b1;
  a.credit = 1'b1;
  a.dir = dir_word(1'b1, 3'd0, 8'h01, 1'b0, 2'd0);
  a.targets = 8'h01;
  alloc(a, idx);
  wait_retire(idx, 200);
  check(gntd_log.size() == 1, "grant read after a clean owner");
  if (gntd_log.size() == 1) begin
    check(gntd_log[0].hdr == gnt_hdr(line, OPC_RU, ST_E, 4'd6), "grant header");
    check(
        gntd_log[0].data0 == 256'h1111 && gntd_log[0].data1 == 256'h2222 && !gntd_log[0].poison0 &&
            gntd_log[0].poison1,
        "grant data from the array");
  end
  if (cmp_log.size() == 1)
    check_dir(cmp_log[0].dir, dir_word(1'b1, 3'd6, 8'h40, 1'b0, 2'd0), "read unique");
  else check(1'b0, "read unique completion");
  repeat (10) @(negedge clk);
  check(u_snoop.sdata_count_q == 3'd4, "unused snoop data buffer returned");
  end_test("trans_clean_owner");
endtask

task automatic test_maintenance();
  alloc_t a;
  int idx;
  logic [41:0] line = 42'h0c_0000_0c00;
  begin_test();
  resp_data[5] = 1'b1;
  a = blank_alloc();
  a.kind = 2'd3;
  a.line = line;
  a.set = 9'd12;
  a.way = 4'd7;
  a.src = 4'd0;
  a.opc = OPC_MAINT;
  a.targets = 8'hff;
  a.wb = 1'b1;
  a.wbi = 4'd2;
  alloc(a, idx);
  check(idx == 32, "maintenance entry");
  @(negedge clk);
  check(!ms_maint_free && ms_free_count == 6'd32, "maintenance entry busy, miss entries free");
  wait_retire(idx, 300);
  resp_data[5] = 1'b0;
  check(snp_log.size() == 1 && snp_log[0].targets == 8'hff, "broadcast invalidation");
  check(wb_log.size() == 2 && wb_log[0].idx == 4'd2 && wb_log[1].data == core_beat(5, line, 1),
        "owner data to the writeback entry");
  check(release_log.size() == 1 && release_log[0] == 4'd2, "writeback released");
  check(
      cmp_log.size() == 1 && cmp_log[0].tag_we && !cmp_log[0].tag_valid && cmp_log[0].dir == 15'd0,
      "line invalidated");
  check(rd_log.size() == 0 && gntd_log.size() == 0 && gntn_log.size() == 0, "no read and no grant");
  end_test("maintenance");
endtask

task automatic test_merge();
  alloc_t a;
  int idx;
  logic [41:0] line = 42'h0d_0000_0d00;
  begin_test();
  mem_latency = 60;
  a = blank_alloc();
  a.line = line;
  a.set = 9'd13;
  a.way = 4'd5;
  a.src = 4'd3;
  a.opc = OPC_RS;
  a.gst = ST_E;
  a.gdat = 1'b1;
  a.gnt = 1'b1;
  alloc(a, idx);
  for (int m = 0; m < 4; m++) begin
    cam(line, 9'd13);
    check(ms_cam_mergeable_t2, $sformatf("mergeable with %0d merged", m));
    merge(idx);
  end
  cam(line, 9'd13);
  check(ms_cam_hit_t2 && !ms_cam_mergeable_t2, "not mergeable with four merged");
  mem_latency = 12;
  wait_retire(idx, 300);
  end_test("merge");
endtask

task automatic test_order();
  alloc_t a;
  int idx;
  int unsigned last_departure;
  logic [41:0] line = 42'h0e_0000_0e00;
  begin_test();
  t4_grant(2, 30);
  t4_grant(2, 40);
  last_departure = cycle + 38;
  a = blank_alloc();
  a.kind = 2'd2;
  a.line = line;
  a.set = 9'd14;
  a.way = 4'd8;
  a.src = 4'd0;
  a.opc = OPC_RU;
  a.gst = ST_E;
  a.gdat = 1'b1;
  a.gnt = 1'b1;
  a.credit = 1'b1;
  a.dir = dir_word(1'b0, 3'd0, 8'h04, 1'b0, 2'd0);
  a.targets = 8'h04;
  alloc(a, idx);
  wait_retire(idx, 300);
  check(snp_log.size() == 1 && snp_log[0].at > last_departure, "snoop waits for earlier grants");
  end_test("order");
endtask

task automatic test_poison();
  alloc_t a;
  int idx;
  logic [41:0] line = 42'h0f_0000_0f00;
  begin_test();
  poison_fill = 1'b1;
  a = blank_alloc();
  a.line = line;
  a.set = 9'd15;
  a.way = 4'd0;
  a.src = 4'd5;
  a.opc = OPC_RS;
  a.gst = ST_E;
  a.gdat = 1'b1;
  a.gnt = 1'b1;
  alloc(a, idx);
  wait_retire(idx, 200);
  poison_fill = 1'b0;
  check(array[{9'd15, 4'd0, 1'b0}][256] && array[{9'd15, 4'd0, 1'b1}][256],
        "poisoned fill written poisoned");
  if (gntd_log.size() == 1)
    check_grant(gntd_log[0], gnt_hdr(line, OPC_RS, ST_E, 4'd5), mem_beat(line, 0), mem_beat(line, 1
                ), 1'b1, "poisoned grant");
  else check(1'b0, "poisoned grant");
  end_test("poison");
endtask

task automatic test_snoop_credits();
  alloc_t a;
  int idx[3];
  int unsigned released;
  begin_test();
  credit_hold[1] = 1'b1;
  for (int t = 0; t < 3; t++) begin
    a = blank_alloc();
    a.kind = 2'd2;
    a.line = 42'h10_0000_0000 + 42'(t << 8);
    a.set = 9'(100 + t);
    a.way = 4'd1;
    a.src = 4'd0;
    a.opc = OPC_RU;
    a.gst = ST_E;
    a.gdat = 1'b1;
    a.gnt = 1'b1;
    a.credit = 1'b1;
    a.dir = dir_word(1'b0, 3'd0, 8'h02, 1'b0, 2'd0);
    a.targets = 8'h02;
    alloc(a, idx[t]);
  end
  repeat (40) @(negedge clk);
  check(snp_log.size() == 2, "two snoops use both credits of the core");
  released = cycle;
  credit_hold[1] = 1'b0;
  for (int t = 0; t < 3; t++) wait_retire(idx[t], 300);
  check(snp_log.size() == 3 && snp_log[2].at > released, "third snoop waits for a credit");
  end_test("snoop_credits");
endtask

task automatic test_stress();
  alloc_t a;
  int idx;
  int seen[int];
  begin_test();
  cmp_ready_pct = 40;
  rd_ready_pct = 50;
  dreq_ready_pct = 50;
  mem_latency = 100;
  for (int n = 0; n < 32; n++) begin
    a = blank_alloc();
    a.line = 42'h20_0000_0000 + 42'(n << 8);
    a.set = 9'(200 + n);
    a.way = 4'(n);
    a.src = 4'(n % 9);
    a.opc = OPC_RS;
    a.gst = n % 9 == 8 ? ST_I : ST_E;
    a.gdat = 1'b1;
    a.gnt = 1'b1;
    alloc(a, idx);
    check(idx == n, $sformatf("allocation %0d takes the lowest free entry", n));
  end
  @(negedge clk);
  check(ms_free_count == 6'd0 && bk_mshr_busy == 6'd32, "all miss entries busy");
  mem_latency = 12;
  for (int t = 0; t < 2000 && retire_log.size() < 32; t++) @(negedge clk);
  check(retire_log.size() == 32, "every entry retires");
  foreach (retire_log[r]) seen[int'(retire_log[r].idx)] = 1;
  check(seen.size() == 32, "each entry retires once");
  check(gntd_log.size() == 32, "every miss granted");
  foreach (gntd_log[g]) begin
    logic [41:0] line;
    line = gntd_log[g].hdr[41:0];
    check(gntd_log[g].data0 == mem_beat(line, 0) && gntd_log[g].data1 == mem_beat(line, 1),
          "stress grant data");
  end
  check(cmp_log.size() == 32, "every miss completed");
  cmp_ready_pct  = 70;
  rd_ready_pct   = 80;
  dreq_ready_pct = 80;
  end_test("stress");
endtask

task automatic run_tests();
  test_miss_forward();
  test_miss_no_credit();
  test_victim_owner();
  test_victim_shared();
  test_wb_without_snoop();
  test_noalloc();
  test_trans_downgrade();
  test_trans_upgrade();
  test_trans_clean_owner();
  test_maintenance();
  test_merge();
  test_order();
  test_poison();
  test_snoop_credits();
  test_stress();
  $display("retirement after the last fill beat: worst %0d cycles with a free credit",
           worst_retire);
endtask
