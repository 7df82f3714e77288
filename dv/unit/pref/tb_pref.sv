module tb_pref;
  import pref_model_pkg::*;

  localparam int DRAIN_READY_CYCLES = 200;
  localparam int DRAIN_LIMIT = 40000;
  localparam int TRAIN_GAP = 8;
  localparam int HOLD_CYCLES = 64;
  localparam int QUIET_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic cp_train_valid = 1'b0;
  logic [47:0] cp_train_addr = '0;
  logic pf_req_valid;
  logic [47:0] pf_req_addr;
  logic cp_pf_ready = 1'b1;
  logic [23:0] bk_mshr_busy = '0;
  logic cfg_pref_en = 1'b1;
  logic [3:0] cfg_pref_degree = 4'd2;
  logic [5:0] cfg_pref_threshold = 6'd63;
  logic pf_drop_valid;
  logic [1:0] pf_drop_bank;

  yl2_pref dut (
    .clk(clk),
    .rst_n(rst_n),
    .cp_train_valid(cp_train_valid),
    .cp_train_addr(cp_train_addr),
    .pf_req_valid(pf_req_valid),
    .pf_req_addr(pf_req_addr),
    .cp_pf_ready(cp_pf_ready),
    .bk_mshr_busy(bk_mshr_busy),
    .cfg_pref_en(cfg_pref_en),
    .cfg_pref_degree(cfg_pref_degree),
    .cfg_pref_threshold(cfg_pref_threshold),
    .pf_drop_valid(pf_drop_valid),
    .pf_drop_bank(pf_drop_bank)
  );

  string test = "stride_pos1";
  int seed = 1;
  int cycle;
  int errors;

  pref_model model = new();
  bit [47:0] expected_take[$];
  int expected_drop[$];
  bit [47:0] seen[$];
  int expected_takes, expected_drops, takes, drops;
  string history[$];

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) $display("FAIL %s seed=%0d cycle=%0d: %s", test, seed, cycle, what);
    if (errors == 1) begin
      $display("  last training accesses (cycle:address):");
      foreach (history[i]) $display("    %s", history[i]);
      $display("  still expected: %0d prefetches, %0d drops", expected_take.size(), expected_drop.size());
      foreach (expected_take[i]) $display("    prefetch %h", expected_take[i]);
      foreach (expected_drop[i]) $display("    drop bank %0d", expected_drop[i]);
    end
  endfunction

  // ready pattern
  bit backpressure;
  bit hold;
  bit pattern = 1'b1;
  int stretch;

  always @(negedge clk) begin
    if (backpressure) begin
      if (stretch == 0) begin
        pattern = !pattern;
        stretch = pattern ? 1 + $urandom_range(29) : 20 + $urandom_range(130);
      end
      stretch--;
    end else begin
      pattern = 1'b1;
    end
    cp_pf_ready = pattern && !hold;
  end

  // monitor
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (pf_req_valid && cp_pf_ready) begin
        takes++;
        seen.push_back(pf_req_addr);
        if (pf_req_addr[5:0] != 6'd0) fail($sformatf("prefetch %h is not line aligned", pf_req_addr));
        if (expected_take.size() == 0) fail($sformatf("extra prefetch %h", pf_req_addr));
        else if (expected_take[0] != pf_req_addr) begin
          fail($sformatf("expected prefetch %h, seen %h", expected_take[0], pf_req_addr));
          void'(expected_take.pop_front());
        end else void'(expected_take.pop_front());
      end
      if (pf_drop_valid) begin
        drops++;
        if (expected_drop.size() == 0) fail($sformatf("extra throttle drop in bank %0d", pf_drop_bank));
        else if (expected_drop[0] != int'(pf_drop_bank)) begin
          fail($sformatf("expected throttle drop in bank %0d, seen bank %0d", expected_drop[0], pf_drop_bank));
          void'(expected_drop.pop_front());
        end else void'(expected_drop.pop_front());
      end
    end
  end

  function automatic bit [47:0] address(bit [35:0] region, int offset);
    return {region, offset[5:0], 6'($urandom_range(63))};
  endfunction

  function automatic bit [35:0] new_region();
    return {4'($urandom), $urandom};
  endfunction

  task automatic wait_drain();
    int waited = 0;
    int ready_cycles = 0;
    while ((expected_take.size() != 0 || expected_drop.size() != 0) && ready_cycles < DRAIN_READY_CYCLES &&
           waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
      if (cp_pf_ready) ready_cycles++;
    end
    if (expected_take.size() != 0) fail($sformatf("missing prefetch %h", expected_take[0]));
    if (expected_drop.size() != 0) fail($sformatf("missing throttle drop in bank %0d", expected_drop[0]));
    expected_take.delete();
    expected_drop.delete();
  endtask

  task automatic pulse(bit [47:0] addr);
    cp_train_valid = 1'b1;
    cp_train_addr = addr;
    @(negedge clk);
    cp_train_valid = 1'b0;
    cp_train_addr = '0;
    history.push_back($sformatf("%0d:%h", cycle, addr));
    if (history.size() > 16) void'(history.pop_front());
  endtask

  // one training access, sent only when the queue has drained
  task automatic train(bit [35:0] region, int offset, output int count);
    bit [47:0] issued[$];
    bit [47:0] line;
    bit [47:0] addr = address(region, offset);

    wait_drain();
    repeat (TRAIN_GAP) @(negedge clk);
    model.train(addr, cfg_pref_en, cfg_pref_degree, issued);
    count = issued.size();

    // A burst longer than the queue is sent with ready held low, so exactly
    // the first four stay and the rest find the queue full.
    if (issued.size() > QUEUE_DEPTH) begin
      hold = 1'b1;
      repeat (2) @(negedge clk);
    end
    foreach (issued[i]) model.arrive(issued[i]);
    while (model.queue.size() != 0) begin
      if (model.leave(bk_mshr_busy, cfg_pref_threshold, line)) begin
        expected_drop.push_back(int'(line[7:6]));
        expected_drops++;
      end else begin
        expected_take.push_back(line);
        expected_takes++;
      end
    end

    pulse(addr);
    if (hold) begin
      repeat (HOLD_CYCLES) @(negedge clk);
      hold = 1'b0;
    end
  endtask

  task automatic access(bit [35:0] region, int offset);
    int count;
    train(region, offset, count);
  endtask

  task automatic configure(bit enable, int degree, int threshold, bit [23:0] busy);
    wait_drain();
    repeat (TRAIN_GAP) @(negedge clk);
    cfg_pref_en = enable;
    cfg_pref_degree = 4'(degree);
    cfg_pref_threshold = 6'(threshold);
    bk_mshr_busy = busy;
    repeat (4) @(negedge clk);
  endtask

  function automatic bit [23:0] occupancy(int bank0, int bank1, int bank2, int bank3);
    return {6'(bank3), 6'(bank2), 6'(bank1), 6'(bank0)};
  endfunction

  task automatic stream(bit [35:0] region, int first, int stride, int accesses);
    int offset = first;
    for (int i = 0; i < accesses && offset >= 0 && offset <= LAST_OFFSET; i++) begin
      access(region, offset);
      offset += stride;
    end
  endtask

  function automatic void expect_some();
    if (expected_takes == 0) fail("the test expected no prefetch, so it checks nothing");
  endfunction

  function automatic bit seen_offset(bit [35:0] region, int offset);
    foreach (seen[i]) if (seen[i] == {region, offset[5:0], 6'd0}) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void expect_within(bit [35:0] region);
    foreach (seen[i]) if (seen[i][47:12] != region) fail($sformatf("prefetch %h left region %h", seen[i], region));
  endfunction

  task automatic check_count(bit [35:0] region, int offset, int wanted, string what);
    int count;
    train(region, offset, count);
    if (count != wanted) fail($sformatf("model issued %0d lines at %s, %0d by the rules", count, what, wanted));
  endtask

  // tests

  task automatic test_stride_pos1();
    bit [35:0] region = new_region();
    configure(1, 2, 63, '0);
    stream(region, $urandom_range(20), 1, 14);
    expect_some();
  endtask

  task automatic test_stride_neg1();
    bit [35:0] region = new_region();
    configure(1, 3, 63, '0);
    stream(region, 45 + $urandom_range(18), -1, 16);
    expect_some();
  endtask

  task automatic test_stride_pos3();
    bit [35:0] region = new_region();
    configure(1, 3, 63, '0);
    stream(region, $urandom_range(2), 3, 22);
    expect_some();
    expect_within(region);
  endtask

  task automatic test_stream_up();
    bit [35:0] region = new_region();
    configure(1, 4, 63, '0);
    stream(region, 0, 1, 64);
    access(region + 36'd1, 0);
    access(region + 36'd1, 1);
    expect_some();
    expect_within(region);
    if (!seen_offset(region, LAST_OFFSET)) fail("the last line of the region was never prefetched");
  endtask

  task automatic test_stream_down();
    bit [35:0] region = new_region();
    configure(1, 4, 63, '0);
    stream(region, LAST_OFFSET, -1, 64);
    expect_some();
    expect_within(region);
    if (!seen_offset(region, 0)) fail("line 0 of the region was never prefetched");
  endtask

  task automatic test_random();
    configure(1, 4, 63, '0);
    for (int i = 0; i < 300; i++) access(new_region(), $urandom_range(LAST_OFFSET));
    wait_drain();
    if (expected_takes != 0) fail($sformatf("model expected %0d prefetches from random accesses", expected_takes));
    if (takes != 0) fail($sformatf("%0d prefetches issued for random accesses", takes));
  endtask

  // random offsets in a few regions, so strides repeat by chance
  task automatic test_mixed();
    bit [35:0] regions[3];
    foreach (regions[i]) regions[i] = new_region();
    for (int i = 0; i < 400; i++) begin
      if (i % 50 == 0) configure(1, 1 + $urandom_range(9), 63, '0);
      access(regions[$urandom_range(2)], $urandom_range(LAST_OFFSET));
    end
    for (int i = 0; i < 200; i++) begin
      int region = $urandom_range(2);
      int offset = int'(model.entries[model.lookup(regions[region])].last) + $urandom_range(3) - 1;
      if (offset < 0 || offset > LAST_OFFSET) offset = $urandom_range(LAST_OFFSET);
      access(regions[region], offset);
    end
    expect_some();
  endtask

  task automatic test_stride_change();
    bit [35:0] region = new_region();
    int offset;
    int stride;
    configure(1, 2, 63, '0);

    // directed
    check_count(region, 10, 0, "allocation");
    check_count(region, 12, 0, "first delta");
    check_count(region, 14, 2, "confidence 1");
    check_count(region, 14, 0, "delta 0");
    check_count(region, 17, 0, "new stride");
    check_count(region, 20, 2, "new stride confirmed");
    check_count(region, 23, 1, "stride 3 again");
    check_count(region, 22, 0, "reversal");
    check_count(region, 21, 2, "reversal confirmed");

    // random strides
    region = new_region();
    offset = 32;
    for (int i = 0; i < 40; i++) begin
      int length = 1 + $urandom_range(4);
      stride = $urandom_range(6) - 3;
      if (stride == 0) stride = 1;
      for (int j = 0; j < length; j++) begin
        if (offset + stride < 0 || offset + stride > LAST_OFFSET) stride = -stride;
        offset += stride;
        access(region, offset);
      end
    end
    expect_some();
  endtask

  task automatic test_lru();
    bit [35:0] regions[12];
    bit [35:0] fresh[9];
    int offsets[12];
    int strides[12];
    foreach (regions[i]) regions[i] = new_region() & ~36'hFF | 36'(i);
    foreach (fresh[i]) fresh[i] = new_region() & ~36'hFF | 36'(16 + i);
    configure(1, 2, 63, '0);

    // directed victim choice
    for (int i = 0; i < 8; i++) access(regions[i], 0);
    for (int i = 0; i < 8; i++) access(regions[i], 1);
    check_count(regions[0], 2, 2, "refreshed region 0");
    check_count(regions[8], 0, 0, "ninth region");
    check_count(regions[1], 2, 0, "evicted region 1");
    check_count(regions[3], 2, 2, "kept region 3");
    check_count(regions[2], 2, 0, "evicted region 2");
    check_count(regions[0], 3, 1, "kept region 0");

    // a hit with delta 0 also refreshes the entry
    for (int i = 0; i < 8; i++) access(fresh[i], 0);
    for (int i = 0; i < 8; i++) access(fresh[i], 1);
    check_count(fresh[0], 1, 0, "delta 0");
    check_count(fresh[8], 0, 0, "ninth fresh region");
    check_count(fresh[0], 2, 2, "region refreshed by delta 0");
    check_count(fresh[1], 2, 0, "evicted fresh region 1");

    // random interleave of twelve streams
    foreach (offsets[i]) begin
      strides[i] = i % 3 == 0 ? -1 : 1 + i % 2;
      offsets[i] = strides[i] < 0 ? 63 : 0;
    end
    for (int i = 0; i < 400; i++) begin
      int pick = $urandom_range(i % 100 < 50 ? 8 : 11);
      access(regions[pick], offsets[pick]);
      offsets[pick] += strides[pick];
      if (offsets[pick] < 0 || offsets[pick] > LAST_OFFSET) offsets[pick] = strides[pick] < 0 ? 63 : 0;
    end
    expect_some();
  endtask

  task automatic test_disable();
    bit [35:0] regions[3];
    foreach (regions[i]) regions[i] = new_region();

    configure(1, 0, 63, '0);
    stream(regions[0], 0, 1, 10);
    configure(1, 2, 63, '0);
    check_count(regions[0], 10, 0, "degree restored");
    stream(regions[0], 11, 1, 4);

    configure(0, 2, 63, '0);
    stream(regions[1], 0, 1, 10);
    configure(1, 2, 63, '0);
    check_count(regions[1], 10, 0, "enable restored");

    // the table keeps its state while disabled
    check_count(regions[2], 0, 0, "allocation");
    check_count(regions[2], 1, 0, "first delta");
    configure(0, 2, 63, '0);
    stream(regions[2], 2, 1, 3);
    configure(1, 2, 63, '0);
    check_count(regions[2], 5, 0, "delta across the disabled accesses");
    check_count(regions[2], 9, 2, "stride 4 confirmed");
    wait_drain();
    if (takes != expected_takes) fail("prefetch count differs from the model");
    expect_some();
  endtask

  task automatic test_degree_max();
    int degrees[3] = '{8, 9, 15};
    foreach (degrees[d]) begin
      bit [35:0] up = new_region();
      bit [35:0] down = new_region();
      configure(1, degrees[d], 63, '0);
      check_count(up, 0, 0, "allocation");
      check_count(up, 1, 0, "first delta");
      check_count(up, 2, 8, "eight candidates");
      stream(up, 3, 1, 20);
      stream(down, LAST_OFFSET, -2, 12);
    end
    expect_some();
  endtask

  task automatic test_throttle();
    int thresholds[5] = '{8, 1, 63, 0, 24};
    bit [23:0] busy[5];
    busy[0] = occupancy(8, 7, 20, 0);
    busy[1] = occupancy(0, 1, 63, 2);
    busy[2] = occupancy(63, 62, 0, 63);
    busy[3] = occupancy(0, 0, 5, 63);
    busy[4] = occupancy(23, 24, 25, 31);
    foreach (thresholds[t]) begin
      configure(1, 1 + $urandom_range(3), thresholds[t], busy[t]);
      stream(new_region(), $urandom_range(3), 1, 20);
      stream(new_region(), LAST_OFFSET - $urandom_range(3), -3, 12);
    end
    if (expected_drops == 0 || drops == 0) fail("no throttle drop expected or seen");
    expect_some();
  endtask

  task automatic test_backpressure();
    bit [35:0] regions[3];
    int offsets[3];
    int strides[3] = '{1, -2, 3};
    foreach (regions[i]) regions[i] = new_region();
    foreach (offsets[i]) offsets[i] = strides[i] < 0 ? 63 : 0;
    configure(1, 4, 63, '0);
    backpressure = 1'b1;
    for (int i = 0; i < 150; i++) begin
      int pick = $urandom_range(2);
      if (i % 30 == 0) configure(1, 1 + $urandom_range(7), 63, '0);
      access(regions[pick], offsets[pick]);
      offsets[pick] += strides[pick];
      if (offsets[pick] < 0 || offsets[pick] > LAST_OFFSET) offsets[pick] = strides[pick] < 0 ? 63 : 0;
    end
    wait_drain();
    backpressure = 1'b0;
    expect_some();
  endtask

  task automatic test_reset_mid();
    bit [35:0] region = new_region();
    bit [47:0] issued[$];
    int earlier;
    configure(1, 4, 63, '0);
    stream(region, 0, 1, 3);
    wait_drain();
    earlier = expected_takes;
    if (earlier == 0) fail("no prefetch before the reset");

    // fill the queue with ready held low, then reset with it full
    hold = 1'b1;
    repeat (2) @(negedge clk);
    for (int offset = 3; offset < 9; offset++) begin
      bit [47:0] addr = address(region, offset);
      model.train(addr, 1'b1, 4, issued);
      pulse(addr);
      repeat (TRAIN_GAP) @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (!pf_req_valid) fail("queue empty with ready held low");
    #3 rst_n = 1'b0;
    model.clear();
    repeat (5) @(negedge clk);
    if (pf_req_valid) fail("prefetch valid during reset");
    #2 rst_n = 1'b1;
    hold = 1'b0;
    repeat (QUIET_CYCLES) @(negedge clk);

    // the stream resumes on an empty table
    check_count(region, 9, 0, "allocation after reset");
    check_count(region, 10, 0, "first delta after reset");
    check_count(region, 11, 4, "confidence 1 after reset");
    stream(region, 12, 1, 6);
    if (expected_takes == earlier) fail("no prefetch after the reset");
  endtask

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    case (test)
      "stride_pos1": test_stride_pos1();
      "stride_neg1": test_stride_neg1();
      "stride_pos3": test_stride_pos3();
      "stream_up": test_stream_up();
      "stream_down": test_stream_down();
      "random": test_random();
      "mixed": test_mixed();
      "stride_change": test_stride_change();
      "lru": test_lru();
      "disable": test_disable();
      "degree_max": test_degree_max();
      "throttle": test_throttle();
      "backpressure": test_backpressure();
      "reset_mid": test_reset_mid();
      default: fail($sformatf("unknown test %s", test));
    endcase

    wait_drain();
    repeat (QUIET_CYCLES) @(negedge clk);
    if (takes != expected_takes) fail($sformatf("%0d prefetches seen, %0d expected", takes, expected_takes));
    if (drops != expected_drops) fail($sformatf("%0d throttle drops seen, %0d expected", drops, expected_drops));
    $display("%s %s seed=%0d: %0d prefetches, %0d throttle drops, %0d discarded at a full queue, %0d cycles",
             errors == 0 ? "PASS" : "FAIL", test, seed, takes, drops, model.discarded, cycle);
    $finish;
  end

endmodule
