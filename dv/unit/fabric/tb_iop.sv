module tb_iop;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  always #5 clk = ~clk;

  localparam int SRC_IO = 8;
  localparam logic [3:0] OPC_READ_UNCACHED = 4'd5;
  localparam logic [3:0] OPC_WRITE_UNCACHED = 4'd6;
  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // AXI slave
  logic [3:0] s_axi_awid = '0;
  logic [47:0] s_axi_awaddr = '0;
  logic [7:0] s_axi_awlen = '0;
  logic [2:0] s_axi_awsize = '0;
  logic [1:0] s_axi_awburst = '0;
  logic s_axi_awvalid = 1'b0;
  logic s_axi_awready;
  logic [255:0] s_axi_wdata = '0;
  logic [31:0] s_axi_wstrb = '0;
  logic s_axi_wlast = 1'b0;
  logic s_axi_wvalid = 1'b0;
  logic s_axi_wready;
  logic [3:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready = 1'b0;
  logic [3:0] s_axi_arid = '0;
  logic [47:0] s_axi_araddr = '0;
  logic [7:0] s_axi_arlen = '0;
  logic [2:0] s_axi_arsize = '0;
  logic [1:0] s_axi_arburst = '0;
  logic s_axi_arvalid = 1'b0;
  logic s_axi_arready;
  logic [3:0] s_axi_rid;
  logic [255:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready = 1'b0;

  // crossbar side
  logic io_req_valid;
  logic xb_req_ready = 1'b0;
  logic [1:0] io_req_bank;
  logic [61:0] io_req_hdr;
  logic [255:0] io_req_data;
  logic [31:0] io_req_mask;
  logic io_req_poison;
  logic io_req_last;
  logic [3:0] xb_req_credit = '0;
  logic [3:0] xb_gntd_valid = '0;
  logic [211:0] xb_gntd_hdr = '0;
  logic [1023:0] xb_gntd_data = '0;
  logic [3:0] xb_gntd_poison = '0;
  logic [3:0] xb_gntd_last = '0;
  logic [3:0] xb_gntn_valid = '0;
  logic [211:0] xb_gntn_hdr = '0;
  logic [3:0] io_gntd_credit;
  logic [3:0] io_gntn_credit;

  yl2_iop u_iop (.*);

  int seed = 1;
  longint cycle = 0;
  int errors = 0;
  string case_name = "start";
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void error(input string text);
    $display("ERROR cycle %0d (%s): %s", cycle, case_name, text);
    errors++;
  endfunction

  // bank model: line store, grants after a random or per-line latency, in any order
  int lane_ready_pct = 100;
  int latency_min = 4;
  int latency_max = 30;
  int slow_latency[longint];
  logic [511:0] bank_store[longint];
  int line_requests = 0;

  typedef struct {
    longint line;
    bit write;
    logic [511:0] data;
    logic [63:0] mask;
    longint due;
  } bank_req_t;

  bank_req_t pending[4][$];
  longint credit_due[4][$];
  int gntd_credits[4] = '{4, 4, 4, 4};
  int gntn_credits[4] = '{4, 4, 4, 4};
  int bank_open[4] = '{0, 0, 0, 0};
  bit second_beat[4] = '{0, 0, 0, 0};
  bank_req_t beat_message[4];
  bank_req_t current;
  bit request_mid = 1'b0;

  function automatic logic [511:0] bank_line(input longint line);
    logic [511:0] value;
    if (bank_store.exists(line)) return bank_store[line];
    for (int word = 0; word < 8; word++)
    value[64*word+:64] = {16'hC0DE, 48'((line << 6) + 8 * word)};
    return value;
  endfunction

  always @(posedge clk) xb_req_ready <= $urandom_range(0, 99) < lane_ready_pct;

  // request lane
  always @(posedge clk) begin
    if (rst_n && io_req_valid && xb_req_ready) begin
      automatic int bank = int'(io_req_bank);
      if (!request_mid) begin
        current.line  = longint'(io_req_hdr[47:6]);
        current.write = io_req_hdr[51:48] == OPC_WRITE_UNCACHED;
        current.data  = '0;
        current.mask  = '0;
        if (io_req_hdr[61:58] != 4'(SRC_IO))
          error($sformatf("request source %0d", io_req_hdr[61:58]));
        if (io_req_hdr[7:6] != io_req_bank) error("request bank field");
        if (!current.write && io_req_hdr[51:48] != OPC_READ_UNCACHED)
          error($sformatf("request opcode %0d", io_req_hdr[51:48]));
        bank_open[bank]++;
        if (bank_open[bank] > 4) error($sformatf("more than four requests in bank %0d", bank));
        line_requests++;
      end
      if (current.write) begin
        automatic int half = request_mid ? 1 : (io_req_last ? int'(io_req_hdr[5]) : 0);
        if (io_req_mask == '0) error($sformatf("write beat with no byte at line %h", current.line));
        current.data[256*half+:256] = io_req_data;
        current.mask[32*half+:32]   = io_req_mask;
      end
      request_mid = !io_req_last;
      if (io_req_last) begin
        current.due = cycle + longint'($urandom_range(latency_min, latency_max));
        if (slow_latency.exists(current.line))
          current.due = cycle + longint'(slow_latency[current.line]);
        pending[bank].push_back(current);
        credit_due[bank].push_back(cycle + longint'($urandom_range(1, 6)));
      end
    end
  end

  // credits and grants
  always @(posedge clk) begin
    for (int bank = 0; bank < 4; bank++) begin
      xb_req_credit[bank] <= 1'b0;
      xb_gntd_valid[bank] <= 1'b0;
      xb_gntn_valid[bank] <= 1'b0;
      if (credit_due[bank].size() > 0 && credit_due[bank][0] <= cycle) begin
        void'(credit_due[bank].pop_front());
        xb_req_credit[bank] <= 1'b1;
        bank_open[bank]--;
      end
      if (io_gntd_credit[bank]) gntd_credits[bank]++;
      if (io_gntn_credit[bank]) gntn_credits[bank]++;

      if (second_beat[bank]) begin
        xb_gntd_valid[bank] <= 1'b1;
        xb_gntd_data[256*bank+:256] <= beat_message[bank].data[511:256];
        xb_gntd_poison[bank] <= 1'b0;
        xb_gntd_last[bank] <= 1'b1;
        second_beat[bank] = 1'b0;
      end else begin
        for (int i = 0; i < pending[bank].size(); i++) begin
          automatic bank_req_t request = pending[bank][i];
          if (request.due > cycle) continue;
          if (request.write && gntn_credits[bank] > 0) begin
            automatic logic [511:0] value = bank_line(request.line);
            for (int k = 0; k < 64; k++) if (request.mask[k]) value[8*k+:8] = request.data[8*k+:8];
            bank_store[request.line] = value;
            gntn_credits[bank]--;
            xb_gntn_valid[bank] <= 1'b1;
            xb_gntn_hdr[53*bank+:53] <= {4'd8, 1'b0, 2'd0, OPC_WRITE_UNCACHED, 42'(request.line)};
            pending[bank].delete(i);
            break;
          end
          if (!request.write && gntd_credits[bank] > 0) begin
            gntd_credits[bank]--;
            beat_message[bank] = request;
            beat_message[bank].data = bank_line(request.line);
            xb_gntd_valid[bank] <= 1'b1;
            xb_gntd_hdr[53*bank+:53] <= {4'd8, 1'b0, 2'd0, OPC_READ_UNCACHED, 42'(request.line)};
            xb_gntd_data[256*bank+:256] <= beat_message[bank].data[255:0];
            xb_gntd_poison[bank] <= 1'b0;
            xb_gntd_last[bank] <= 1'b0;
            second_beat[bank] = 1'b1;
            pending[bank].delete(i);
            break;
          end
        end
      end
    end
  end

  // reference bytes, written as W beats are sent because reads and writes never overlap in time
  byte unsigned reference[longint];

  function automatic byte unsigned reference_byte(input longint address);
    logic [63:0] word;
    if (reference.exists(address)) return reference[address];
    word = {16'hC0DE, 48'(address & ~longint'(7))};
    return word[8*int'(address%8)+:8];
  endfunction

  // bursts, from the AXI rules
  typedef struct {
    logic [3:0] id;
    longint addr;
    int len;
    int size;
    logic [1:0] burst;
    bit illegal;
    int strobe_pct;
  } txn_t;

  function automatic longint beat_addr(input txn_t t, input int n);
    longint bytes = longint'(1) << t.size;
    longint aligned = (t.addr / bytes) * bytes;
    longint total = bytes * (longint'(t.len) + 1);
    longint wrap_base = (t.addr / total) * total;
    longint address;
    if (t.burst == BURST_FIXED || n == 0) return t.addr;
    address = aligned + n * bytes;
    if (t.burst == BURST_WRAP && address >= wrap_base + total) address = address - total;
    return address;
  endfunction

  function automatic bit is_illegal(input txn_t t);
    longint bytes = longint'(1) << t.size;
    longint aligned = (t.addr / bytes) * bytes;
    if (t.size > 5 || t.burst == 2'd3) return 1'b1;
    if (t.burst == BURST_INCR && (aligned % 4096) + bytes * (longint'(t.len) + 1) > 4096)
      return 1'b1;
    if (t.burst == BURST_WRAP && !(t.len == 1 || t.len == 3 || t.len == 7 || t.len == 15))
      return 1'b1;
    if (t.burst == BURST_WRAP && (t.addr % bytes) != 0) return 1'b1;
    return 1'b0;
  endfunction

  // byte lanes of beat n within the 32-byte bus
  function automatic void beat_lanes(input txn_t t, input int n, output int low, output int high);
    longint address = beat_addr(t, n);
    longint bytes = longint'(1) << t.size;
    longint aligned = (address / bytes) * bytes;
    low  = int'(address % 32);
    high = int'(aligned % 32 + bytes - 1);
  endfunction

  function automatic txn_t random_txn(input longint base, input longint span);
    txn_t t;
    int   kind = $urandom_range(0, 99);
    t.id = 4'($urandom_range(0, 15));
    t.size = $urandom_range(0, 5);
    t.strobe_pct = ($urandom_range(0, 9) == 0) ? 0 : 87;
    if (kind < 60) begin
      t.burst = BURST_INCR;
      t.len   = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 255) : $urandom_range(0, 15);
    end else if (kind < 85) begin
      t.burst = BURST_WRAP;
      t.len   = (1 << $urandom_range(1, 4)) - 1;
    end else if (kind < 97) begin
      t.burst = BURST_FIXED;
      t.len   = $urandom_range(0, 15);
    end else begin
      t.burst = 2'($urandom_range(1, 3));
      t.len   = $urandom_range(0, 255);
      t.size  = $urandom_range(0, 7);
    end
    t.addr = base + longint'($urandom_range(0, int'(span) - 1));
    if (t.burst == BURST_WRAP && $urandom_range(0, 9) != 0) t.addr = (t.addr >> t.size) << t.size;
    if (t.burst == BURST_INCR && $urandom_range(0, 9) != 0) begin
      longint bytes = longint'(1) << t.size;
      while (((t.addr & ~(bytes - 1)) % 4096) + bytes * (longint'(t.len) + 1) > 4096 && t.len > 0)
      t.len = t.len / 2;
    end
    t.illegal = is_illegal(t);
    return t;
  endfunction

  txn_t ar_queue[$];
  txn_t aw_queue[$];
  txn_t w_queue[$];
  txn_t r_expected[16][$];
  txn_t b_expected[16][$];
  logic [3:0] aw_order[$];
  logic [3:0] ar_order[$];
  logic [3:0] r_seen[$];
  int r_overtakes = 0;
  int r_beat[16];
  int reads_done = 0;
  int writes_done = 0;
  int b_overtakes = 0;
  logic [3:0] b_seen[$];
  longint r_first_at[$];
  longint r_last_at[$];
  int rready_pct = 100;
  int bready_pct = 100;
  int w_gap_pct = 0;

  // AR driver
  always @(posedge clk) begin
    if (s_axi_arvalid && s_axi_arready) s_axi_arvalid <= 1'b0;
    if ((!s_axi_arvalid || s_axi_arready) && ar_queue.size() > 0) begin
      automatic txn_t t = ar_queue.pop_front();
      s_axi_arvalid <= 1'b1;
      s_axi_arid <= t.id;
      s_axi_araddr <= 48'(t.addr);
      s_axi_arlen <= 8'(t.len);
      s_axi_arsize <= 3'(t.size);
      s_axi_arburst <= t.burst;
      r_expected[t.id].push_back(t);
      ar_order.push_back(t.id);
    end
  end

  // R monitor, per-ID order
  always @(posedge clk) begin
    if (s_axi_rvalid && s_axi_rready) begin
      if (r_expected[s_axi_rid].size() == 0) begin
        error($sformatf("R with ID %0d and no read open", s_axi_rid));
      end else begin
        automatic txn_t t = r_expected[s_axi_rid][0];
        automatic int n = r_beat[s_axi_rid];
        int low;
        int high;
        if (s_axi_rlast != (n == t.len))
          error($sformatf("rlast of ID %0d at beat %0d of %0d", t.id, n, t.len));
        if (t.illegal) begin
          if (s_axi_rresp != RESP_SLVERR)
            error($sformatf("illegal read answered %0d", s_axi_rresp));
          if (s_axi_rdata != '0) error("illegal read returned data");
        end else begin
          if (s_axi_rresp != RESP_OKAY) error($sformatf("read answered %0d", s_axi_rresp));
          beat_lanes(t, n, low, high);
          for (int k = 0; k < 32; k++) begin
            automatic longint address = (beat_addr(t, n) / 32) * 32 + longint'(k);
            automatic byte unsigned want = (k >= low && k <= high) ? reference_byte(address) : 8'd0;
            if (s_axi_rdata[8*k+:8] !== want) begin
              error($sformatf(
                    "read ID %0d addr %h beat %0d byte %h: expected %h, seen %h",
                    t.id,
                    t.addr,
                    n,
                    address,
                    want,
                    s_axi_rdata[8*k+:8]
                    ));
              break;
            end
          end
        end
        if (n == 0) r_first_at.push_back(cycle);
        if (n == t.len) begin
          r_last_at.push_back(cycle);
          foreach (ar_order[i]) begin
            if (ar_order[i] == s_axi_rid) begin
              if (i > 0) r_overtakes++;
              ar_order.delete(i);
              break;
            end
          end
          r_seen.push_back(s_axi_rid);
          void'(r_expected[s_axi_rid].pop_front());
          r_beat[s_axi_rid] = 0;
          reads_done++;
        end else begin
          r_beat[s_axi_rid] = n + 1;
        end
      end
    end
    s_axi_rready <= $urandom_range(0, 99) < rready_pct;
  end

  // AW driver
  always @(posedge clk) begin
    if (s_axi_awvalid && s_axi_awready) s_axi_awvalid <= 1'b0;
    if ((!s_axi_awvalid || s_axi_awready) && aw_queue.size() > 0) begin
      automatic txn_t t = aw_queue.pop_front();
      s_axi_awvalid <= 1'b1;
      s_axi_awid <= t.id;
      s_axi_awaddr <= 48'(t.addr);
      s_axi_awlen <= 8'(t.len);
      s_axi_awsize <= 3'(t.size);
      s_axi_awburst <= t.burst;
      b_expected[t.id].push_back(t);
      aw_order.push_back(t.id);
    end
  end

  // W driver, later beats win
  int w_beat = 0;
  always @(posedge clk) begin
    if (s_axi_wvalid && s_axi_wready) begin
      s_axi_wvalid <= 1'b0;
      if (s_axi_wlast) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
    if ((!s_axi_wvalid || s_axi_wready) && w_queue.size() > 0 && $urandom_range(
            0, 99
        ) >= w_gap_pct) begin
      automatic txn_t t = w_queue[0];
      automatic logic [255:0] data;
      automatic logic [31:0] strobe = '0;
      int low;
      int high;
      for (int k = 0; k < 8; k++) data[32*k+:32] = $urandom;
      beat_lanes(t, w_beat, low, high);
      for (int k = 0; k < 32; k++) strobe[k] = $urandom_range(0, 99) < t.strobe_pct;
      if (!t.illegal)
        for (int k = low; k <= high; k++)
        if (strobe[k]) reference[(beat_addr(t, w_beat)/32)*32+longint'(k)] = data[8*k+:8];
      s_axi_wvalid <= 1'b1;
      s_axi_wdata  <= data;
      s_axi_wstrb  <= strobe;
      s_axi_wlast  <= w_beat == t.len;
    end
  end

  // B monitor, per-ID order
  always @(posedge clk) begin
    if (s_axi_bvalid && s_axi_bready) begin
      if (b_expected[s_axi_bid].size() == 0) begin
        error($sformatf("B with ID %0d and no write open", s_axi_bid));
      end else begin
        automatic txn_t t = b_expected[s_axi_bid].pop_front();
        if (s_axi_bresp != (t.illegal ? RESP_SLVERR : RESP_OKAY))
          error($sformatf("write ID %0d answered %0d, illegal %0d", t.id, s_axi_bresp, t.illegal));
        foreach (aw_order[i]) begin
          if (aw_order[i] == s_axi_bid) begin
            if (i > 0) b_overtakes++;
            aw_order.delete(i);
            break;
          end
        end
        b_seen.push_back(s_axi_bid);
        writes_done++;
      end
    end
    s_axi_bready <= $urandom_range(0, 99) < bready_pct;
  end

  // transactions open as the master counts them, never more than eight of a kind
  int aw_handshakes = 0;
  int b_handshakes = 0;
  int ar_handshakes = 0;
  int rlast_handshakes = 0;
  always @(posedge clk) begin
    if (s_axi_awvalid && s_axi_awready && aw_handshakes - b_handshakes >= 8)
      error($sformatf("AW taken with %0d writes open", aw_handshakes - b_handshakes));
    if (s_axi_arvalid && s_axi_arready && ar_handshakes - rlast_handshakes >= 8)
      error($sformatf("AR taken with %0d reads open", ar_handshakes - rlast_handshakes));

    // and refused only when eight are open, whichever ones they are
    if (init_done && s_axi_awvalid && !s_axi_awready && aw_handshakes - b_handshakes < 8)
      error($sformatf("AW refused with %0d writes open", aw_handshakes - b_handshakes));
    if (init_done && s_axi_arvalid && !s_axi_arready && ar_handshakes - rlast_handshakes < 8)
      error($sformatf("AR refused with %0d reads open", ar_handshakes - rlast_handshakes));
    if (s_axi_awvalid && s_axi_awready) aw_handshakes++;
    if (s_axi_bvalid && s_axi_bready) b_handshakes++;
    if (s_axi_arvalid && s_axi_arready) ar_handshakes++;
    if (s_axi_rvalid && s_axi_rready && s_axi_rlast) rlast_handshakes++;
  end

  int reads_sent = 0;
  int writes_sent = 0;

  task automatic send_write(input txn_t t);
    aw_queue.push_back(t);
    w_queue.push_back(t);
    writes_sent++;
  endtask

  task automatic send_read(input txn_t t);
    ar_queue.push_back(t);
    reads_sent++;
  endtask

  task automatic wait_done();
    int guard = 0;
    while ((reads_done < reads_sent || writes_done < writes_sent) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 200000) begin
      error($sformatf(
            "hang: reads %0d of %0d, writes %0d of %0d",
            reads_done,
            reads_sent,
            writes_done,
            writes_sent
            ));
      $finish;
    end
  endtask

  function automatic txn_t one_txn(input int id, input longint addr, input int len, input int size,
                                   input logic [1:0] burst, input int strobe_pct);
    txn_t t;
    t.id = 4'(id);
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.strobe_pct = strobe_pct;
    t.illegal = is_illegal(t);
    return t;
  endfunction

  // a run with no strobe sends nothing and the burst is still answered
  task automatic test_empty_strobes();
    int sent_before;
    case_name = "empty_strobes";
    sent_before = line_requests;
    send_write(one_txn(1, 64'h1000, 3, 5, BURST_INCR, 0));
    wait_done();
    if (line_requests != sent_before)
      error($sformatf("empty burst sent %0d line requests", line_requests - sent_before));
    sent_before = line_requests;
    send_write(one_txn(2, 64'h1040, 1, 5, BURST_INCR, 0));
    send_write(one_txn(2, 64'h1080, 1, 5, BURST_INCR, 100));
    wait_done();
    if (line_requests != sent_before + 1)
      error($sformatf(
            "two bursts, one with strobes, sent %0d line requests", line_requests - sent_before));
    send_read(one_txn(3, 64'h1000, 7, 5, BURST_INCR, 0));
    wait_done();
  endtask

  // a write to a slow line does not hold back the B of another ID, but holds its own ID
  task automatic test_write_order();
    case_name = "write_order";
    slow_latency[64'h2000>>6] = 400;
    b_seen.delete();
    send_write(one_txn(4, 64'h2000, 1, 5, BURST_INCR, 100));
    send_write(one_txn(4, 64'h2040, 1, 5, BURST_INCR, 100));
    send_write(one_txn(5, 64'h2080, 1, 5, BURST_INCR, 100));
    wait_done();
    if (b_seen.size() != 3 || b_seen[0] != 4'd5 || b_seen[1] != 4'd4 || b_seen[2] != 4'd4)
      error($sformatf("B order %p, expected ID 5 ahead of both writes of ID 4", b_seen));
    slow_latency.delete();
  endtask

  // a read of a slow line holds back its own ID only
  task automatic test_read_order();
    int first_slow;
    case_name = "read_order";
    slow_latency[64'h5000>>6] = 300;
    r_seen.delete();
    send_read(one_txn(1, 64'h5000, 1, 5, BURST_INCR, 0));
    send_read(one_txn(2, 64'h5040, 3, 4, BURST_INCR, 0));
    send_read(one_txn(1, 64'h5080, 0, 5, BURST_INCR, 0));
    send_read(one_txn(3, 64'h50c0, 7, 3, BURST_WRAP, 0));
    send_read(one_txn(3, 64'h5100, 2, 2, BURST_INCR, 0));
    wait_done();
    first_slow = -1;
    foreach (r_seen[i]) if (r_seen[i] == 4'd1 && first_slow < 0) first_slow = i;
    if (r_seen.size() != 5 || first_slow != 3)
      error($sformatf("R order %p, expected IDs 2 and 3 ahead of both reads of ID 1", r_seen));
    slow_latency.delete();
  endtask

  // eight slow transactions fill the table, and a ninth address waits for the first response
  task automatic test_table_full(input bit write);
    int taken_before;
    int answered_before;
    case_name = write ? "table_full_aw" : "table_full_ar";
    for (int i = 0; i < 8; i++) slow_latency[(64'h3000 >> 6) + longint'(i)] = 300;
    taken_before = write ? aw_handshakes : ar_handshakes;
    answered_before = write ? b_handshakes : rlast_handshakes;
    for (int i = 0; i < 9; i++) begin
      if (write) send_write(one_txn(i % 3, 64'h3000 + 64 * i, 1, 5, BURST_INCR, 100));
      else send_read(one_txn(i % 3, 64'h3000 + 64 * i, 1, 5, BURST_INCR, 0));
    end
    repeat (200) @(posedge clk);

    if (write) begin
      if (aw_handshakes - taken_before != 8 || !s_axi_awvalid || b_handshakes != answered_before)
        error($sformatf("%0d AW taken, awvalid %0d, %0d B, expected eight taken and the ninth waiting",
                        aw_handshakes - taken_before, s_axi_awvalid, b_handshakes - answered_before));
    end else begin
      if (ar_handshakes - taken_before != 8 || !s_axi_arvalid || rlast_handshakes != answered_before)
        error($sformatf("%0d AR taken, arvalid %0d, %0d reads done, expected eight taken and the ninth waiting",
                        ar_handshakes - taken_before, s_axi_arvalid, rlast_handshakes - answered_before));
    end

    // the ninth goes once the first answer has been taken
    wait_done();
    if ((write ? aw_handshakes : ar_handshakes) - taken_before != 9)
      error("the ninth address was not taken after the first response");
    slow_latency.delete();
  endtask

  // a slow first transaction holds only its own entry, so eight more can be taken behind it
  task automatic test_table_out_of_order(input bit write);
    int taken_before;
    int answered_before;
    case_name = write ? "table_ooo_aw" : "table_ooo_ar";
    slow_latency[64'h6000 >> 6] = 600;
    taken_before = write ? aw_handshakes : ar_handshakes;
    answered_before = write ? b_handshakes : rlast_handshakes;
    for (int i = 0; i < 12; i++) begin
      if (write) send_write(one_txn(i == 0 ? 0 : 1 + i % 7, 64'h6000 + 64 * i, 1, 5, BURST_INCR, 100));
      else send_read(one_txn(i == 0 ? 0 : 1 + i % 7, 64'h6000 + 64 * i, 1, 5, BURST_INCR, 0));
    end
    repeat (300) @(posedge clk);
    if (write) begin
      if (aw_handshakes - taken_before != 12 || b_handshakes - answered_before != 11)
        error($sformatf("%0d AW taken and %0d B, expected all twelve taken and eleven answered",
                        aw_handshakes - taken_before, b_handshakes - answered_before));
    end else begin
      if (ar_handshakes - taken_before != 12 || rlast_handshakes - answered_before != 11)
        error($sformatf("%0d AR taken and %0d reads done, expected all twelve taken and eleven done",
                        ar_handshakes - taken_before, rlast_handshakes - answered_before));
    end
    wait_done();
    slow_latency.delete();
  endtask

  // Reads whose data is in follow each other on R with no idle cycle, of one ID or of two. The
  // first read waits for its second line, so the data of the two behind it is in by its end.
  task automatic test_read_back_to_back();
    case_name = "read_back_to_back";
    rready_pct = 100;
    for (int pair = 0; pair < 3; pair++) begin
      longint base = 64'h7000 + 256 * pair;
      slow_latency[(base >> 6) + 1] = 90;
      slow_latency[(base >> 6) + 2] = 40;
      slow_latency[(base >> 6) + 3] = 40;
      r_first_at.delete();
      r_last_at.delete();
      send_read(one_txn(2, base, 3, 5, BURST_INCR, 0));
      send_read(one_txn(pair == 1 ? 3 : 2, base + 128, pair == 2 ? 0 : 1, 5, BURST_INCR, 0));
      send_read(one_txn(2, base + 192, 2, 4, BURST_INCR, 0));
      wait_done();
      if (r_first_at.size() != 3 || r_first_at[1] != r_last_at[0] + 1 ||
          r_first_at[2] != r_last_at[1] + 1)
        error($sformatf("set %0d: reads started at %p and ended at %p, expected no idle cycle",
                        pair, r_first_at, r_last_at));
      slow_latency.delete();
    end
  endtask

  // narrow, unaligned, wrapping and fixed reads over known bytes, every beat compared
  task automatic test_narrow_reads();
    case_name = "narrow_reads";
    for (int i = 0; i < 4; i++) send_write(one_txn(6, 64'h4000 + 64 * i, 1, 5, BURST_INCR, 100));
    wait_done();
    rready_pct = 60;
    send_read(one_txn(7, 64'h4003, 19, 2, BURST_INCR, 0));
    send_read(one_txn(8, 64'h40be, 40, 0, BURST_INCR, 0));
    send_read(one_txn(9, 64'h4028, 7, 3, BURST_WRAP, 0));
    send_read(one_txn(10, 64'h4071, 5, 1, BURST_FIXED, 0));
    send_read(one_txn(11, 64'h4011, 3, 4, BURST_INCR, 0));
    send_read(one_txn(12, 64'h403a, 2, 5, BURST_INCR, 0));
    send_read(one_txn(7, 64'h4090, 3, 4, BURST_WRAP, 0));
    wait_done();
    rready_pct = 100;
  endtask

  task automatic test_random(input int phases);
    case_name = "random";
    for (int phase = 0; phase < phases; phase++) begin
      automatic int count = $urandom_range(1, 12);
      rready_pct = (phase % 3 == 0) ? 40 : 100;
      bready_pct = (phase % 4 == 1) ? 30 : 100;
      w_gap_pct = (phase % 5 == 2) ? 30 : 0;
      lane_ready_pct = (phase % 7 == 3) ? 50 : 100;
      for (int i = 0; i < count; i++)
      send_write(random_txn(64'h20000, (phase % 2 == 1) ? 512 : 16384));
      wait_done();
      for (int i = 0; i < count + 2; i++)
      send_read(random_txn(64'h20000, (phase % 2 == 1) ? 512 : 16384));
      wait_done();
    end
    if (b_overtakes == 0) error("no write was answered ahead of an older one of another ID");
    if (r_overtakes == 0) error("no read was returned ahead of an older one of another ID");
  endtask

  initial begin
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    if (s_axi_arready || s_axi_awready || s_axi_wready)
      error("ready sent_before the initialization walk ended");
    init_done <= 1'b1;
    while (!s_axi_arready) @(posedge clk);

    case (test)
      "directed": begin
        test_empty_strobes();
        test_write_order();
        test_table_full(1'b1);
        test_table_full(1'b0);
        test_narrow_reads();
        test_read_order();
        test_table_out_of_order(1'b1);
        test_table_out_of_order(1'b0);
        test_read_back_to_back();
      end
      default: test_random(300);
    endcase

    $display("%0d reads, %0d writes, %0d line requests, %0d B ahead of an older write, %0d R ahead of an older read",
             reads_done, writes_done, line_requests, b_overtakes, r_overtakes);
    if (errors == 0) $display("PASS iop %s seed %0d", test, seed);
    else $display("FAIL iop %s seed %0d: %0d errors", test, seed, errors);
    $finish;
  end

endmodule
