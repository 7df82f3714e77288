module tb_mem;

  localparam int LINE_W = 42;
  localparam int DATA_W = 256;
  localparam int ID_W = 5;
  localparam int ADDR_W = 48;
  localparam int ENTRIES = 32;
  localparam int SLOTS = 16;
  localparam int READ_IDS = 32;
  localparam int POOL = 48;

  logic clk = 0;
  always #5 clk = ~clk;
  logic rst_n;

  logic mm_wb_avail;
  logic [4:0] mm_wb_free_idx;
  logic mm_wb_freed;
  logic tp_wb_alloc_t3;
  logic [LINE_W-1:0] tp_wb_line_t3;
  logic tp_wb_array_t3;
  logic tp_wb_wait_t3;
  logic ms_rd_valid;
  logic mm_rd_ready;
  logic [ID_W-1:0] ms_rd_id;
  logic [LINE_W-1:0] ms_rd_line;
  logic mm_fill_valid;
  logic [ID_W-1:0] mm_fill_id;
  logic mm_fill_beat;
  logic [DATA_W-1:0] mm_fill_data;
  logic mm_fill_poison;
  logic ms_wb_release_valid;
  logic [4:0] ms_wb_release_idx;
  logic dt_wb_valid;
  logic [4:0] dt_wb_idx;
  logic dt_wb_beat;
  logic [DATA_W-1:0] dt_wb_data;
  logic dt_wb_poison;
  logic sn_wb_valid;
  logic [4:0] sn_wb_idx;
  logic sn_wb_beat;
  logic [DATA_W-1:0] sn_wb_data;
  logic sn_wb_poison;
  logic mm_err_valid;
  logic [3:0] mm_err_kind;
  logic [ADDR_W-1:0] mm_err_addr;

  logic [ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wuser;
  logic wvalid;
  logic wready;
  logic [ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic ruser;
  logic rvalid;
  logic rready;

  // fill buffers of yl2_data freed a set number of cycles after the last beat
  int credit_delay;
  bit [63:0] fill_last_history;
  logic [1:0] fill_free;
  wire fill_last = mm_fill_valid && mm_fill_beat;
  assign fill_free = {1'b0, credit_delay == 0 ? fill_last : fill_last_history[credit_delay-1]};

  always @(posedge clk) begin
    fill_last_history <= {fill_last_history[62:0], fill_last};
  end

  yl2_mem u_mem (
      .clk                (clk),
      .rst_n              (rst_n),
      .dir_init_done      (1'b1),
      .mm_wb_avail        (mm_wb_avail),
      .mm_wb_free_idx     (mm_wb_free_idx),
      .mm_wb_freed        (mm_wb_freed),
      .mm_wb_freed_idx    (),
      .dt_fill_free       (fill_free),
      .tp_wb_alloc_t3     (tp_wb_alloc_t3),
      .tp_wb_line_t3      (tp_wb_line_t3),
      .tp_wb_array_t3     (tp_wb_array_t3),
      .tp_wb_wait_t3      (tp_wb_wait_t3),
      .tp_wb_poison_t3    (1'b0),
      .ms_rd_valid        (ms_rd_valid),
      .mm_rd_ready        (mm_rd_ready),
      .ms_rd_id           (ms_rd_id),
      .ms_rd_line         (ms_rd_line),
      .mm_fill_valid      (mm_fill_valid),
      .mm_fill_id         (mm_fill_id),
      .mm_fill_beat       (mm_fill_beat),
      .mm_fill_data       (mm_fill_data),
      .mm_fill_poison     (mm_fill_poison),
      .ms_wb_release_valid(ms_wb_release_valid),
      .ms_wb_release_idx  (ms_wb_release_idx),
      .dt_wb_valid        (dt_wb_valid),
      .dt_wb_idx          (dt_wb_idx),
      .dt_wb_beat         (dt_wb_beat),
      .dt_wb_data         (dt_wb_data),
      .dt_wb_poison       (dt_wb_poison),
      .sn_wb_valid        (sn_wb_valid),
      .sn_wb_idx          (sn_wb_idx),
      .sn_wb_beat         (sn_wb_beat),
      .sn_wb_data         (sn_wb_data),
      .sn_wb_poison       (sn_wb_poison),
      .mm_err_valid       (mm_err_valid),
      .mm_err_kind        (mm_err_kind),
      .mm_err_addr        (mm_err_addr),
      .m_axi_awid         (awid),
      .m_axi_awaddr       (awaddr),
      .m_axi_awlen        (awlen),
      .m_axi_awsize       (awsize),
      .m_axi_awburst      (awburst),
      .m_axi_awcache      (awcache),
      .m_axi_awprot       (awprot),
      .m_axi_awvalid      (awvalid),
      .m_axi_awready      (awready),
      .m_axi_wdata        (wdata),
      .m_axi_wstrb        (wstrb),
      .m_axi_wlast        (wlast),
      .m_axi_wuser        (wuser),
      .m_axi_wvalid       (wvalid),
      .m_axi_wready       (wready),
      .m_axi_bid          (bid),
      .m_axi_bresp        (bresp),
      .m_axi_bvalid       (bvalid),
      .m_axi_bready       (bready),
      .m_axi_arid         (arid),
      .m_axi_araddr       (araddr),
      .m_axi_arlen        (arlen),
      .m_axi_arsize       (arsize),
      .m_axi_arburst      (arburst),
      .m_axi_arcache      (arcache),
      .m_axi_arprot       (arprot),
      .m_axi_arvalid      (arvalid),
      .m_axi_arready      (arready),
      .m_axi_rid          (rid),
      .m_axi_rdata        (rdata),
      .m_axi_rresp        (rresp),
      .m_axi_rlast        (rlast),
      .m_axi_ruser        (ruser),
      .m_axi_rvalid       (rvalid),
      .m_axi_rready       (rready)
  );

  axi_mem_slave u_slave (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot (awprot),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wuser  (wuser),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot (arprot),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .ruser  (ruser),
      .rvalid (rvalid),
      .rready (rready)
  );

  // writeback entry as the rest of the bank sees it
  typedef struct {
    bit                busy;
    logic [LINE_W-1:0] line;
    bit                array;
    bit                waits;
    bit                snoop;
    bit [1:0]          array_sent;
    bit [1:0]          snoop_sent;
    bit                released;
    bit                written;
    bit                w_done;
    int                order;
    logic [DATA_W:0]   array_beat[2];
    logic [DATA_W:0]   snoop_beat[2];
  } entry_t;

  entry_t entries[ENTRIES];
  int slot_owner[SLOTS];
  int w_order[$];
  int w_beats;
  int next_order;
  bit b_error_line[POOL];
  int read_source[READ_IDS];
  int read_source_order[READ_IDS];
  bit read_after_error[READ_IDS];
  logic [LINE_W-1:0] pool[POOL];
  logic [DATA_W:0] latest[POOL][2];
  bit line_reading[POOL];
  int line_allocating;
  bit read_open[READ_IDS];
  int read_line[READ_IDS];
  logic [DATA_W:0] read_expected[READ_IDS][2];
  bit [1:0] read_got[READ_IDS];
  bit request_pending;
  int errors;

  // traffic knobs
  int alloc_percent;
  int read_percent;
  int data_percent;
  bit traffic_on;
  bit plain_writebacks;
  int flood_percent;

  // counts
  int fills;
  int reads_done;
  int forwards;
  int allocations;
  int drops;
  int full_cycles;
  int same_line_chains;
  int read_errors_seen;
  int write_errors_seen;
  int forwards_after_w;
  int reads_after_b_error;
  int allocs_slots_full;
  int resets;

  // W beats after the held B responses are let go
  bit w_burst_on;
  int w_burst_beats;
  int w_burst_target;
  int w_burst_first;
  int w_burst_last;
  int w_burst_cycle;

  // waits for the buffer read port and for a fill credit under a forward flood
  bit wait_watch;
  int w_wait;
  int w_wait_max;
  int w_reads_seen;
  int store_wait;
  int store_wait_max;
  int store_firsts_seen;
  int forward_cycles;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("tb_mem at %0t: %s", $time, what);
  endtask

  function automatic logic [DATA_W:0] random_beat(int poison_percent);
    logic [DATA_W:0] value;
    for (int word = 0; word < DATA_W / 32; word++) value[word*32+:32] = $urandom();
    value[DATA_W] = $urandom_range(99) < poison_percent;
    return value;
  endfunction

  function automatic int pool_index(logic [LINE_W-1:0] line);
    for (int i = 0; i < POOL; i++) if (pool[i] == line) return i;
    return -1;
  endfunction

  // a line may be read when every entry of it has its data and release
  function automatic bit line_settled(int index);
    foreach (entries[i]) begin
      if (entries[i].busy && entries[i].line == pool[index]) begin
        if (entries[i].array && entries[i].array_sent != 2'b11) return 0;
        if (entries[i].snoop && entries[i].snoop_sent != 2'b11) return 0;
        if (entries[i].waits && !entries[i].released) return 0;
      end
    end
    return line_allocating != index;
  endfunction

  function automatic int free_entries();
    int count = 0;
    for (int i = 0; i < ENTRIES; i++) if (!u_mem.wb_valid[i]) count++;
    return count;
  endfunction

  task automatic resync();
    foreach (entries[i]) entries[i].busy = 0;
    w_order.delete();
    w_beats = 0;
    foreach (b_error_line[i]) b_error_line[i] = 0;
    foreach (read_open[i]) read_open[i] = 0;
    foreach (line_reading[i]) line_reading[i] = 0;
    line_allocating = -1;
    request_pending = 0;
    u_slave.errors_sent.delete();
    for (int i = 0; i < POOL; i++) begin
      latest[i][0] = u_slave.read_beat(pool[i], 0);
      latest[i][1] = u_slave.read_beat(pool[i], 1);
    end
  endtask

  // observe the cycle that ends at this edge, then drive the next one
  always @(posedge clk) begin
    if (rst_n) begin
      // reservation, using the index offered in this cycle
      if (tp_wb_alloc_t3) begin
        automatic int index = pool_index(tp_wb_line_t3);
        automatic entry_t entry;
        if (entries[mm_wb_free_idx].busy)
          fail($sformatf("entry %0d handed out twice", mm_wb_free_idx));
        foreach (entries[i])
        if (entries[i].busy && entries[i].line == tp_wb_line_t3) same_line_chains++;
        entry.busy = 1;
        entry.line = tp_wb_line_t3;
        entry.array = tp_wb_array_t3;
        entry.waits = tp_wb_wait_t3;
        entry.snoop = tp_wb_wait_t3 && $urandom_range(99) < 70;
        entry.array_sent = 0;
        entry.snoop_sent = 0;
        entry.released = 0;
        entry.written = 0;
        entry.w_done = 0;
        entry.order = next_order++;
        for (int beat = 0; beat < 2; beat++) begin
          entry.array_beat[beat] = random_beat(5);
          entry.snoop_beat[beat] = random_beat(5);
        end
        entries[mm_wb_free_idx] = entry;
        if (entry.snoop) latest[index] = entry.snoop_beat;
        else if (entry.array) latest[index] = entry.array_beat;
        line_allocating = -1;
        allocations++;
      end

      if (dt_wb_valid) entries[dt_wb_idx].array_sent[dt_wb_beat] = 1;
      if (sn_wb_valid) entries[sn_wb_idx].snoop_sent[sn_wb_beat] = 1;
      if (ms_wb_release_valid) begin
        entries[ms_wb_release_idx].released = 1;
        if (!entries[ms_wb_release_idx].array && !entries[ms_wb_release_idx].snoop) begin
          entries[ms_wb_release_idx].busy = 0;
          drops++;
        end
      end
      // a write takes the oldest unwritten entry of its line, its W beats follow in AW order
      if (awvalid && awready) begin
        automatic int owner = -1;
        foreach (entries[i])
        if (entries[i].busy && !entries[i].written && entries[i].line == awaddr[ADDR_W-1:6] &&
            (owner < 0 || entries[i].order < entries[owner].order))
          owner = i;
        if (owner < 0) fail($sformatf("write of line %h with no entry", awaddr[ADDR_W-1:6]));
        else begin
          entries[owner].written = 1;
          slot_owner[awid[3:0]] = owner;
          w_order.push_back(owner);
        end
      end
      if (wvalid && wready && wlast && w_order.size() > 0)
        entries[w_order.pop_front()].w_done = 1;
      if (tp_wb_alloc_t3 && tp_wb_array_t3 && &u_mem.slot_valid) allocs_slots_full++;
      if (bvalid && bready) begin
        automatic int owner = slot_owner[bid[3:0]];
        entries[owner].busy = 0;
        if (bresp[1]) b_error_line[pool_index(entries[owner].line)] = 1;
      end

      if (ms_rd_valid && mm_rd_ready) request_pending = 0;
      if (!mm_wb_avail) full_cycles++;

      // fills against the model
      if (mm_fill_valid) begin
        automatic int id = mm_fill_id;
        fills++;
        if (!read_open[id]) fail($sformatf("fill for idle ID %0d", id));
        else if (read_got[id][mm_fill_beat])
          fail($sformatf("beat %0d of ID %0d twice", mm_fill_beat, id));
        else begin
          if (!u_slave.read_from_memory[id] && read_got[id] == 2'b00 &&
              entries[read_source[id]].busy && entries[read_source[id]].order == read_source_order[id] &&
              entries[read_source[id]].w_done)
            forwards_after_w++;
          read_got[id][mm_fill_beat] = 1;
          if (u_slave.read_from_memory[id] && u_slave.r_error_sent[id][mm_fill_beat]) begin
            if (!mm_fill_poison) fail($sformatf("error beat of ID %0d not poisoned", id));
          end else if ({mm_fill_poison, mm_fill_data} !== read_expected[id][mm_fill_beat]) begin
            fail($sformatf(
                 "fill ID %0d beat %0d line %h: got %b/%h expected %b/%h",
                 id,
                 mm_fill_beat,
                 pool[read_line[id]],
                 mm_fill_poison,
                 mm_fill_data[31:0],
                 read_expected[id][mm_fill_beat][DATA_W],
                 read_expected[id][mm_fill_beat][31:0]
                 ));
          end
          if (read_got[id] == 2'b11) begin
            read_open[id] = 0;
            line_reading[read_line[id]] = 0;
            reads_done++;
            if (!u_slave.read_from_memory[id]) forwards++;
            if (read_after_error[id]) reads_after_b_error++;
          end
        end
      end

      // error events in order per kind
      if (mm_err_valid) begin
        automatic int match = -1;
        foreach (u_slave.errors_sent[i])
        if (match < 0 && u_slave.errors_sent[i].kind == mm_err_kind) match = i;
        if (match < 0) fail($sformatf("unexpected error event kind %0d", mm_err_kind));
        else begin
          if (mm_err_addr !== {u_slave.errors_sent[match].line, 6'b0})
            fail($sformatf("error event kind %0d address %h", mm_err_kind, mm_err_addr));
          if (mm_err_kind == 5) read_errors_seen++;
          else write_errors_seen++;
          u_slave.errors_sent.delete(match);
        end
      end

      // next cycle
      tp_wb_alloc_t3 <= 0;
      dt_wb_valid <= 0;
      sn_wb_valid <= 0;
      ms_wb_release_valid <= 0;

      if (traffic_on && line_allocating < 0 && $urandom_range(
              99
          ) < alloc_percent && free_entries() - int'(tp_wb_alloc_t3) > 0) begin
        automatic int index = $urandom_range(POOL - 1);
        automatic bit in_buffer = 0;
        foreach (entries[i]) if (entries[i].busy && entries[i].line == pool[index]) in_buffer = 1;
        if (!line_reading[index] && !(plain_writebacks && in_buffer)) begin
          automatic int kind = plain_writebacks ? 0 : $urandom_range(3);
          tp_wb_alloc_t3 <= 1;
          tp_wb_line_t3  <= pool[index];
          tp_wb_array_t3 <= kind != 3;
          tp_wb_wait_t3  <= kind >= 2;
          line_allocating = index;
        end
      end

      if ($urandom_range(99) < data_percent) begin
        automatic int pick = $urandom_range(2 * ENTRIES - 1);
        for (int step = 0; step < 2 * ENTRIES; step++) begin
          automatic int slot = (pick + step) % (2 * ENTRIES);
          if (entries[slot/2].busy && entries[slot/2].array && !entries[slot/2].array_sent[slot%2]) begin
            dt_wb_valid <= 1;
            dt_wb_idx <= 5'(slot / 2);
            dt_wb_beat <= slot % 2;
            {dt_wb_poison, dt_wb_data} <= entries[slot/2].array_beat[slot%2];
            break;
          end
        end
      end

      if ($urandom_range(99) < data_percent) begin
        automatic int pick = $urandom_range(2 * ENTRIES - 1);
        for (int step = 0; step < 2 * ENTRIES; step++) begin
          automatic int slot = (pick + step) % (2 * ENTRIES);
          if (entries[slot/2].busy && entries[slot/2].snoop && !entries[slot/2].snoop_sent[slot%2]) begin
            sn_wb_valid <= 1;
            sn_wb_idx <= 5'(slot / 2);
            sn_wb_beat <= slot % 2;
            {sn_wb_poison, sn_wb_data} <= entries[slot/2].snoop_beat[slot%2];
            break;
          end
        end
      end

      // a release follows the snoop data, the array copy may still be on its way
      if ($urandom_range(99) < data_percent / 2) begin
        automatic int pick = $urandom_range(ENTRIES - 1);
        for (int step = 0; step < ENTRIES; step++) begin
          automatic int slot = (pick + step) % ENTRIES;
          if (entries[slot].busy && entries[slot].waits && !entries[slot].released &&
              (!entries[slot].snoop || entries[slot].snoop_sent == 2'b11) &&
              !(sn_wb_valid && sn_wb_idx == slot)) begin
            ms_wb_release_valid <= 1;
            ms_wb_release_idx   <= 5'(slot);
            break;
          end
        end
      end

      if (!request_pending) begin
        ms_rd_valid <= 0;
        if (traffic_on && $urandom_range(99) < read_percent) begin
          automatic int index = $urandom_range(POOL - 1);
          automatic int id = $urandom_range(READ_IDS - 1);
          if ($urandom_range(99) < flood_percent) begin
            automatic int held[$];
            for (int i = 0; i < POOL; i++) begin
              automatic bit in_buffer = 0;
              foreach (entries[e]) if (entries[e].busy && entries[e].line == pool[i]) in_buffer = 1;
              if (in_buffer && !line_reading[i] && line_settled(i)) held.push_back(i);
            end
            if (held.size() > 0) index = held[$urandom_range(held.size()-1)];
          end
          for (int step = 0; step < READ_IDS && read_open[id]; step++) id = (id + 1) % READ_IDS;
          if (!line_reading[index] && !read_open[id] && line_settled(index)) begin
            ms_rd_valid <= 1;
            ms_rd_id <= ID_W'(id);
            ms_rd_line <= pool[index];
            request_pending = 1;
            read_open[id] = 1;
            read_line[id] = index;
            read_got[id] = 0;
            read_expected[id] = latest[index];
            read_after_error[id] = b_error_line[index];
            read_source[id] = 0;
            read_source_order[id] = -1;
            foreach (entries[i])
            if (entries[i].busy && entries[i].line == pool[index] &&
                entries[i].order > read_source_order[id]) begin
              read_source[id] = i;
              read_source_order[id] = entries[i].order;
            end
            line_reading[index] = 1;
            u_slave.read_from_memory[id] = 0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && w_burst_on) begin
      if (wvalid && wready) begin
        if (w_burst_beats == 0) w_burst_first = w_burst_cycle;
        w_burst_beats++;
        if (w_burst_beats == w_burst_target) w_burst_last = w_burst_cycle;
      end
      w_burst_cycle++;
    end
  end

  // A W beat with a free W queue place waits for the read port at most two cycles in a row.
  // Some stored first beat leaves within four cycles with a free credit, counted since the
  // last one left.
  always @(posedge clk) begin
    if (rst_n && wait_watch) begin
      if ((u_mem.w_order_valid || u_mem.wr_start) && u_mem.w_space && !u_mem.w_read) w_wait++;
      else w_wait = 0;
      if (w_wait > w_wait_max) w_wait_max = w_wait;
      if (u_mem.w_read) w_reads_seen++;

      if ((u_mem.held0 & ~u_mem.released) == 0 || u_mem.store_first) store_wait = 0;
      else if (u_mem.credits_q != 0) store_wait++;
      if (store_wait > store_wait_max) store_wait_max = store_wait;
      if (u_mem.store_first) store_firsts_seen++;
      if (u_mem.rq_valid && u_mem.forward) forward_cycles++;
    end
  end

  task automatic run_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    traffic_on = 0;
    data_percent = 80;
    u_slave.hold_b = 0;
    for (int wait_cycles = 0; wait_cycles < 20000; wait_cycles++) begin
      bit idle = !request_pending;
      foreach (entries[i]) if (entries[i].busy) idle = 0;
      foreach (read_open[i]) if (read_open[i]) idle = 0;
      if (idle && u_mem.wb_valid == 0 && u_slave.reads_open == 0) return;
      @(posedge clk);
    end
    fail("traffic did not drain");
  endtask

  task automatic check_memory();
    for (int i = 0; i < POOL; i++)
      for (int beat = 0; beat < 2; beat++)
        if (u_slave.read_beat(pool[i], beat) !== latest[i][beat])
          fail($sformatf("memory line %h beat %0d differs from the last writeback", pool[i], beat));
  endtask

  task automatic reset_block(int cycles);
    @(negedge clk);
    rst_n = 0;
    repeat (cycles) @(negedge clk);
    resync();
    tp_wb_alloc_t3 = 0;
    ms_rd_valid = 0;
    dt_wb_valid = 0;
    sn_wb_valid = 0;
    ms_wb_release_valid = 0;
    rst_n = 1;
    resets++;
  endtask

  initial begin
    errors = 0;
    traffic_on = 0;
    plain_writebacks = 0;
    flood_percent = 0;
    credit_delay = 0;
    wait_watch = 0;
    alloc_percent = 20;
    read_percent = 30;
    data_percent = 40;
    for (int i = 0; i < POOL; i++) begin
      pool[i] = {$urandom(), $urandom()};
      // a few lines share their low bits
      if (i % 6 == 5) pool[i] = {~pool[i-1][LINE_W-1:32], pool[i-1][31:0]};
    end
    rst_n = 0;
    reset_block(5);

    // normal traffic
    traffic_on = 1;
    run_cycles(6000);

    // B held until the buffer fills, reads are forwarded meanwhile
    drain();
    traffic_on = 1;
    alloc_percent = 60;
    plain_writebacks = 1;
    u_slave.hold_b = 1;
    run_cycles(2500);

    // Lines that waited for a slot are written back to back once the B responses come, so
    // 2n beats of n writes take 2n cycles, with two to spare.
    begin
      automatic int waiting;
      automatic int beats;
      read_percent = 0;
      u_slave.ready_percent = 100;
      run_cycles(50);
      waiting = $countones(u_mem.write_ready);
      beats = 2 * (waiting < SLOTS ? waiting : SLOTS);
      w_burst_beats = 0;
      w_burst_cycle = 0;
      w_burst_target = beats;
      w_burst_on = 1;
      u_slave.hold_b = 0;
      run_cycles(4 * beats + 20);
      w_burst_on = 0;
      if (waiting < 8) fail($sformatf("only %0d lines waited for a write slot", waiting));
      else if (w_burst_beats < beats)
        fail($sformatf("%0d W beats after the release, expected %0d", w_burst_beats, beats));
      else if (w_burst_last - w_burst_first > beats + 2)
        fail($sformatf("%0d W beats took %0d cycles", beats, w_burst_last - w_burst_first + 1));
      $display("tb_mem: %0d lines waited for a slot, their %0d W beats took %0d cycles", waiting,
               beats, w_burst_last - w_burst_first + 1);
      u_slave.ready_percent = 80;
      read_percent = 30;
    end
    plain_writebacks = 0;
    alloc_percent = 20;
    run_cycles(1500);
    if (full_cycles == 0) fail("writeback buffer never filled");
    if (u_slave.max_writes_open != SLOTS)
      fail($sformatf("only %0d writes open at most", u_slave.max_writes_open));
    if (allocs_slots_full == 0) fail("no dirty victim arrived while every write slot was in use");
    if (forwards_after_w == 0) fail("no read forwarded from an entry waiting for its B");

    // every read ID in flight
    u_slave.read_latency_min = 300;
    u_slave.read_latency_max = 400;
    alloc_percent = 5;
    read_percent = 100;
    run_cycles(2000);
    u_slave.read_latency_min = 20;
    u_slave.read_latency_max = 60;
    alloc_percent = 20;
    read_percent = 30;
    run_cycles(1000);
    if (u_slave.max_reads_open != 32)
      fail($sformatf("only %0d reads open at most", u_slave.max_reads_open));

    // error responses
    u_slave.r_error_percent = 10;
    u_slave.b_error_percent = 10;
    run_cycles(4000);
    u_slave.r_error_percent = 0;
    u_slave.b_error_percent = 0;
    drain();
    check_memory();
    if (u_slave.errors_sent.size() != 0) fail("error events missing");
    if (read_errors_seen == 0 || write_errors_seen == 0) fail("no error events seen");
    if (reads_after_b_error == 0) fail("no read of a line whose writeback had a B error");

    // A read of a line held in the buffer waits to be forwarded in nearly every cycle, while
    // writebacks wait for the buffer read port and R beats wait in the fill store for credits
    // that come back late.
    begin
      automatic int writes_before = u_slave.writes_done;
      automatic int reads_before = reads_done;
      automatic int forwards_before = forwards;
      drain();
      run_cycles(70);
      credit_delay = 8;
      flood_percent = 85;
      u_slave.write_latency_min = 150;
      u_slave.write_latency_max = 250;
      u_slave.ready_percent = 100;
      u_slave.r_gap_percent = 0;
      u_slave.read_latency_min = 10;
      u_slave.read_latency_max = 20;
      plain_writebacks = 1;
      alloc_percent = 30;
      data_percent = 80;
      read_percent = 100;
      traffic_on = 1;
      w_wait_max = 0;
      store_wait_max = 0;
      w_reads_seen = 0;
      store_firsts_seen = 0;
      forward_cycles = 0;
      wait_watch = 1;
      run_cycles(4000);
      wait_watch = 0;
      drain();
      run_cycles(70);
      credit_delay = 0;
      $display(
          "tb_mem: forward flood, %0d forwarded, %0d reads, %0d writes, W read waited %0d cycles at most, stored first beat %0d, %0d cycles with a forward waiting, %0d W reads, %0d stored lines",
          forwards - forwards_before, reads_done - reads_before,
          u_slave.writes_done - writes_before, w_wait_max, store_wait_max, forward_cycles,
          w_reads_seen, store_firsts_seen);
      if (w_wait_max > 2)
        fail($sformatf("a W beat waited %0d cycles for the buffer read port", w_wait_max));
      if (store_wait_max > 4)
        fail($sformatf("a stored first beat waited %0d cycles with a free credit", store_wait_max));
      if (forwards - forwards_before < 500 || forward_cycles < 3000 || w_reads_seen < 200 ||
          store_firsts_seen < 30)
        fail($sformatf(
             "forward flood reached too little: %0d forwards, %0d cycles, %0d W reads, %0d stored lines",
             forwards - forwards_before,
             forward_cycles,
             w_reads_seen,
             store_firsts_seen
             ));
      u_slave.write_latency_min = 5;
      u_slave.write_latency_max = 30;
      u_slave.ready_percent = 80;
      u_slave.read_latency_min = 20;
      u_slave.read_latency_max = 60;
      u_slave.r_gap_percent = 20;
      plain_writebacks = 0;
      flood_percent = 0;
      alloc_percent = 20;
      data_percent = 40;
      read_percent = 30;
      check_memory();
    end

    // reset with traffic in flight, then carry on
    traffic_on = 1;
    u_slave.r_gap_percent = 5;
    run_cycles(1000 + $urandom_range(500));
    reset_block(3);
    traffic_on = 1;
    run_cycles(3000);
    drain();
    check_memory();

    if (forwards == 0 || drops == 0 || same_line_chains == 0) fail("a case was never reached");
    if (u_slave.protocol_errors != 0) fail("AXI slave found protocol errors");
    $display(
        "tb_mem: %0d allocations, %0d drops, %0d same-line chains, %0d writes, %0d reads, %0d forwarded",
        allocations, drops, same_line_chains, u_slave.writes_done, reads_done, forwards);
    $display(
        "tb_mem: %0d full cycles, %0d reads and %0d writes open at most, %0d read and %0d write errors, %0d resets",
        full_cycles, u_slave.max_reads_open, u_slave.max_writes_open, read_errors_seen,
        write_errors_seen, resets);
    $display(
        "tb_mem: %0d victims reserved with every write slot in use, %0d reads forwarded after the last W beat, %0d reads after a B error",
        allocs_slots_full, forwards_after_w, reads_after_b_error);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
