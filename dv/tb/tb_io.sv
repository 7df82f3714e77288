module tb_io #(
    parameter int IOP_EN = 1
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic [  3:0] awid,
    output logic [ 47:0] awaddr,
    output logic [  7:0] awlen,
    output logic [  2:0] awsize,
    output logic [  1:0] awburst,
    output logic         awvalid,
    input  logic         awready,
    output logic [255:0] wdata,
    output logic [ 31:0] wstrb,
    output logic         wlast,
    output logic         wvalid,
    input  logic         wready,
    input  logic [  3:0] bid,
    input  logic [  1:0] bresp,
    input  logic         bvalid,
    output logic         bready,
    output logic [  3:0] arid,
    output logic [ 47:0] araddr,
    output logic [  7:0] arlen,
    output logic [  2:0] arsize,
    output logic [  1:0] arburst,
    output logic         arvalid,
    input  logic         arready,
    input  logic [  3:0] rid,
    input  logic [255:0] rdata,
    input  logic [  1:0] rresp,
    input  logic         rlast,
    input  logic         rvalid,
    output logic         rready,
    output logic         busy
);

  import tb_pkg::*;

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam int STRB_FULL = 0;
  localparam int STRB_RANDOM = 1;
  localparam int STRB_NONE = 2;
  localparam int KEEP = 4096;

  import "DPI-C" function int yl2_io_write_open(
    input longint line,
    input bit [511:0] data,
    input bit [63:0] mask
  );
  import "DPI-C" function void yl2_io_write_commit(
    input longint line,
    input int slot
  );
  import "DPI-C" function void yl2_io_read_check(
    input longint addr,
    input bit [255:0] data,
    input int lanes,
    input int slverr,
    input longint from
  );

  class io_txn;
    bit write;
    logic [3:0] id;
    logic [47:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    bit illegal;
    int serial;
    longint issued;
    longint accepted;
    longint done;
    int beats;
    bit data_sent;
    longint data_cycle;
    logic [255:0] beat_data[$];
    logic [31:0] beat_strb[$];
    logic [41:0] lines[$];
    logic [511:0] line_data[$];
    logic [63:0] line_mask[$];
    int slots[$];
    logic [1:0] resp[$];
  endclass

  // knobs
  bit random_on = 1'b0;
  int issue_pct = 30;
  int write_pct = 50;
  int ar_pct = 80;
  int aw_pct = 80;
  int w_pct = 80;
  int rready_pct = 100;
  int bready_pct = 100;
  int id_count = 4;
  int max_reads = 8;
  int max_writes = 6;
  int narrow_pct = 30;
  int long_pct = 15;
  int fixed_pct = 20;
  int wrap_pct = 20;
  int illegal_pct = 0;
  int strobe_random_pct = 40;
  int hang_limit = 20_000;
  logic [47:0] regions[$];
  int region_bytes = 1024;

  // state
  io_txn commands[$];
  io_txn ar_queue[$];
  io_txn aw_queue[$];
  io_txn w_order[$];
  io_txn reads_open[$];
  io_txn writes_open[$];
  io_txn by_serial[int];
  int kept[$];
  int reads_in_flight;
  int writes_in_flight;
  int serial_next;
  longint word_sequence;
  longint rng_state;
  bit ar_shown;
  bit aw_shown;
  bit w_shown;
  bit r_stalled;
  bit b_stalled;
  logic [3:0] r_last_id;
  logic [255:0] r_last_data;
  logic [1:0] r_last_resp;
  logic r_last_last;
  logic [3:0] b_last_id;
  logic [1:0] b_last_resp;
  bit hang_reported;

  // statistics
  longint r_beats = 0;
  longint w_beats = 0;
  longint r_bytes = 0;
  longint w_bytes = 0;
  longint reads_done = 0;
  longint writes_done = 0;
  longint overtaken = 0;
  longint slverr_beats = 0;

  function automatic int random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state[31:0] & 32'h7fffffff);
  endfunction

  function automatic int random_below(input int limit);
    if (limit <= 1) return 0;
    return random32() % limit;
  endfunction

  function automatic bit chance(input int pct);
    if (pct >= 100) return 1'b1;
    if (pct <= 0) return 1'b0;
    return random_below(100) < pct;
  endfunction

  // bijective mix, so distinct sequence numbers give distinct words
  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [63:0] fresh_word();
    word_sequence++;
    return mix64({8'hD8, 56'(word_sequence)});
  endfunction

  function automatic void error(input logic [47:0] addr, input string text);
    yl2_ref_fail(8, longint'(addr), text);
  endfunction

  // burst arithmetic
  function automatic bit is_illegal(input logic [47:0] addr, input logic [7:0] len,
                                    input logic [2:0] size, input logic [1:0] burst);
    longint bytes;
    longint aligned;
    if (size > 3'd5 || burst == 2'd3) return 1'b1;
    bytes = longint'(1) << size;
    aligned = longint'(addr) & ~(bytes - 1);
    case (burst)
      BURST_WRAP:
      return !(len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15) || aligned != longint'(addr);
      BURST_INCR: return (longint'(addr) >> 12) != ((aligned + (longint'(len) + 1) * bytes - 1) >> 12);
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [47:0] beat_addr(input io_txn t, input int n);
    longint bytes;
    longint aligned;
    longint total;
    longint lower;
    bytes = longint'(1) << t.size;
    aligned = longint'(t.addr) & ~(bytes - 1);
    case (t.burst)
      BURST_FIXED: return t.addr;
      BURST_WRAP: begin
        total = bytes * (longint'(t.len) + 1);
        lower = longint'(t.addr) & ~(total - 1);
        return 48'(lower + (longint'(t.addr) - lower + longint'(n) * bytes) % total);
      end
      default: return n == 0 ? t.addr : 48'(aligned + longint'(n) * bytes);
    endcase
  endfunction

  function automatic logic [31:0] beat_lanes(input io_txn t, input int n);
    logic [47:0] a;
    int bytes;
    int low;
    int high;
    logic [31:0] lanes;
    a = beat_addr(t, n);
    bytes = 1 << t.size;
    low = int'(a[4:0]);
    high = (int'(a[4:0]) & ~(bytes - 1)) + bytes - 1;
    lanes = '0;
    for (int lane = low; lane <= high; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  // transaction set-up, write data and the line writes it makes
  function automatic io_txn make_txn(input bit write, input int id, input logic [47:0] addr,
                                     input int len, input int size, input logic [1:0] burst,
                                     input int strobe_mode);
    io_txn t;
    int index[logic [41:0]];
    logic [41:0] previous_line;
    bit any_line;
    t = new;
    t.write = write;
    t.id = 4'(id);
    t.addr = addr;
    t.len = 8'(len);
    t.size = 3'(size);
    t.burst = burst;
    t.illegal = is_illegal(addr, 8'(len), 3'(size), burst);
    t.serial = serial_next++;
    t.accepted = -1;
    t.done = -1;
    any_line = 1'b0;
    previous_line = '0;
    if (!write) return t;

    for (int n = 0; n <= len; n++) begin
      logic [255:0] data;
      logic [31:0] strb;
      logic [31:0] lanes;
      logic [47:0] base;
      lanes = t.illegal ? '1 : beat_lanes(t, n);
      base = t.illegal ? '0 : beat_addr(t, n);
      base[4:0] = 5'd0;
      for (int word = 0; word < 4; word++) begin
        logic [63:0] value;
        value = fresh_word();
        data[64*word+:64] = value;
      end
      case (strobe_mode)
        STRB_FULL: strb = lanes;
        STRB_NONE: strb = '0;
        default: strb = lanes & ((32'(random32()) << 16) ^ 32'(random32()));
      endcase

      // lanes not written carry a value the line must never take
      for (int lane = 0; lane < 32; lane++)
      if (!strb[lane]) data[8*lane+:8] = ~data[8*lane+:8];
      t.beat_data.push_back(data);
      t.beat_strb.push_back(strb);
      if (t.illegal || IOP_EN == 0) continue;

      // a wrap back into a line already written is a second line request of its own
      if (strb != '0) begin
        if (any_line && base[47:6] != previous_line && index.exists(base[47:6]))
          index.delete(base[47:6]);
        previous_line = base[47:6];
        any_line = 1'b1;
      end

      for (int lane = 0; lane < 32; lane++) begin
        logic [47:0] byte_addr;
        logic [41:0] line;
        logic [511:0] merged;
        logic [63:0] mask;
        int slot;
        if (!strb[lane]) continue;
        byte_addr = base + 48'(lane);
        line = byte_addr[47:6];
        if (!index.exists(line)) begin
          index[line] = t.lines.size();
          t.lines.push_back(line);
          t.line_data.push_back('0);
          t.line_mask.push_back('0);
        end
        slot = index[line];
        merged = t.line_data[slot];
        mask = t.line_mask[slot];
        merged[8*byte_addr[5:0]+:8] = data[8*lane+:8];
        mask[byte_addr[5:0]] = 1'b1;
        t.line_data[slot] = merged;
        t.line_mask[slot] = mask;
      end
    end
    return t;
  endfunction

  function automatic void keep(input io_txn t);
    by_serial[t.serial] = t;
    kept.push_back(t.serial);
    if (kept.size() > KEEP) by_serial.delete(kept.pop_front());
    commands.push_back(t);
  endfunction

  // directed transactions, named by serial number
  function automatic int push_read(input int id, input logic [47:0] addr, input int len,
                                   input int size, input logic [1:0] burst);
    io_txn t;
    t = make_txn(1'b0, id, addr, len, size, burst, STRB_FULL);
    keep(t);
    return t.serial;
  endfunction

  function automatic int push_write(input int id, input logic [47:0] addr, input int len,
                                    input int size, input logic [1:0] burst,
                                    input int strobe_mode);
    io_txn t;
    t = make_txn(1'b1, id, addr, len, size, burst, strobe_mode);
    keep(t);
    return t.serial;
  endfunction

  function automatic bit is_done(input int serial);
    return by_serial.exists(serial) && by_serial[serial].done >= 0;
  endfunction

  function automatic longint done_cycle(input int serial);
    return by_serial.exists(serial) ? by_serial[serial].done : -1;
  endfunction

  function automatic longint accept_cycle(input int serial);
    return by_serial.exists(serial) ? by_serial[serial].accepted : -1;
  endfunction

  function automatic int beat_count(input int serial);
    return by_serial.exists(serial) && !by_serial[serial].write ? by_serial[serial].resp.size() : 0;
  endfunction

  function automatic logic [255:0] read_data(input int serial, input int beat);
    if (!by_serial.exists(serial) || beat >= by_serial[serial].beat_data.size()) return 'x;
    return by_serial[serial].beat_data[beat];
  endfunction

  function automatic logic [1:0] response(input int serial, input int beat);
    if (!by_serial.exists(serial) || beat >= by_serial[serial].resp.size()) return 'x;
    return by_serial[serial].resp[beat];
  endfunction

  function automatic logic [47:0] beat_address(input int serial, input int beat);
    return beat_addr(by_serial[serial], beat);
  endfunction

  function automatic logic [31:0] beat_lane_mask(input int serial, input int beat);
    return beat_lanes(by_serial[serial], beat);
  endfunction

  function automatic int line_count(input int serial);
    return by_serial.exists(serial) ? by_serial[serial].lines.size() : 0;
  endfunction

  function automatic logic [41:0] line_at(input int serial, input int index);
    return by_serial[serial].lines[index];
  endfunction

  function automatic logic [511:0] line_bytes(input int serial, input int index);
    return by_serial[serial].line_data[index];
  endfunction

  function automatic logic [63:0] line_mask(input int serial, input int index);
    return by_serial[serial].line_mask[index];
  endfunction

  // random burst inside a region or from a line of the shared pool
  // knobs given on the command line replace the ones the test set
  function automatic void take_plusargs();
    int value;
    if ($value$plusargs("io_issue_pct=%d", value)) issue_pct = value;
    if ($value$plusargs("io_write_pct=%d", value)) write_pct = value;
    if ($value$plusargs("io_narrow_pct=%d", value)) narrow_pct = value;
    if ($value$plusargs("io_long_pct=%d", value)) long_pct = value;
    if ($value$plusargs("io_fixed_pct=%d", value)) fixed_pct = value;
    if ($value$plusargs("io_wrap_pct=%d", value)) wrap_pct = value;
    if ($value$plusargs("io_illegal_pct=%d", value)) illegal_pct = value;
    if ($value$plusargs("io_strobe_random_pct=%d", value)) strobe_random_pct = value;
    if ($value$plusargs("io_ids=%d", value)) id_count = value;
  endfunction

  function automatic void random_txn();
    bit write;
    int id;
    int size;
    int len;
    int roll;
    logic [1:0] burst;
    logic [47:0] addr;
    longint bytes;
    longint aligned;
    longint room;
    write = chance(write_pct);
    if (write && writes_in_flight >= max_writes) return;
    if (!write && reads_in_flight >= max_reads) return;
    id = random_below(id_count);
    size = chance(narrow_pct) ? random_below(5) : 5;
    roll = random_below(100);
    burst = roll < fixed_pct ? BURST_FIXED : roll < fixed_pct + wrap_pct ? BURST_WRAP : BURST_INCR;
    roll = random_below(100);
    if (roll < 30) len = 0;
    else if (roll < 100 - long_pct) len = 1 + random_below(15);
    else len = 16 + random_below(240);

    if (regions.size() > 0 && (pool.size() == 0 || chance(50)))
      addr = regions[random_below(regions.size())] + 48'(random_below(region_bytes));
    else if (pool.size() > 0) addr = {pool[random_below(pool.size())], 6'(random_below(64))};
    else addr = 48'(random_below(1 << 20));

    bytes = longint'(1) << size;
    if (burst == BURST_WRAP) begin
      case (random_below(4))
        0: len = 1;
        1: len = 3;
        2: len = 7;
        default: len = 15;
      endcase
      addr = 48'(longint'(addr) & ~(bytes - 1));
    end
    if (burst == BURST_INCR) begin
      aligned = longint'(addr) & ~(bytes - 1);
      room = ((longint'(addr) | 64'hFFF) + 1 - aligned) / bytes;
      if (longint'(len) + 1 > room) len = int'(room) - 1;
    end

    // a few illegal ones on purpose
    if (chance(illegal_pct)) begin
      case (random_below(4))
        0: size = 6 + random_below(2);
        1: begin
          burst = BURST_WRAP;
          len = 2 + 2 * random_below(7);
        end
        2: begin
          burst = BURST_WRAP;
          size = 1 + random_below(5);
          len = 3;
          addr = addr | 48'd1;
        end
        default: begin
          burst = BURST_INCR;
          size = 5;
          len = 127 + random_below(129);
          addr = {addr[47:12], 12'hF00};
        end
      endcase
    end
    keep(make_txn(write, id, addr, len, size, burst,
                  chance(strobe_random_pct) ? STRB_RANDOM : STRB_FULL));
  endfunction

  function automatic void issue_commands();
    while (commands.size() > 0) begin
      io_txn t;
      t = commands[0];
      if (t.write && writes_in_flight >= max_writes) return;
      if (!t.write && reads_in_flight >= max_reads) return;
      void'(commands.pop_front());
      t.issued = cycle;
      if (t.write) begin
        writes_in_flight++;
        aw_queue.push_back(t);
        w_order.push_back(t);
      end else begin
        reads_in_flight++;
        ar_queue.push_back(t);
      end
    end
  endfunction

  function automatic void keep_done(input io_txn t);
    t.done = cycle;
  endfunction

  function automatic int popcount(input logic [31:0] value);
    int count;
    count = 0;
    for (int lane = 0; lane < 32; lane++) count += int'(value[lane]);
    return count;
  endfunction

  // read beat against the head read of its ID
  function automatic void take_r();
    io_txn t;
    int found;
    int n;
    logic [47:0] a;
    logic [31:0] lanes;
    found = -1;
    foreach (reads_open[i])
    if (reads_open[i].id == rid) begin
      found = i;
      break;
    end
    if (found < 0) begin
      error('0, $sformatf("R beat with ID %0d and no read outstanding on that ID", rid));
      return;
    end
    t = reads_open[found];
    n = t.beats;
    r_beats++;
    t.resp.push_back(rresp);
    t.beat_data.push_back(rdata);
    if (rlast != (n == int'(t.len)))
      error(t.addr, $sformatf("read ID %0d serial %0d: rlast %0d on beat %0d of %0d", rid, t.serial,
                              rlast, n, int'(t.len) + 1));

    if (IOP_EN == 0 || t.illegal) begin
      logic [1:0] want;
      want = IOP_EN == 0 ? RESP_DECERR : RESP_SLVERR;
      if (rresp != want)
        error(t.addr, $sformatf("read serial %0d beat %0d: rresp %0d, expected %0d (%s)", t.serial,
                                n, rresp, want, IOP_EN == 0 ? "no I/O port" : "illegal burst"));
      if (rdata != '0)
        error(t.addr, $sformatf("read serial %0d beat %0d: data not zero on an error response",
                                t.serial, n));
    end else begin
      a = beat_addr(t, n);
      lanes = beat_lanes(t, n);
      r_bytes += longint'(popcount(lanes));
      if (rresp != RESP_OKAY && rresp != RESP_SLVERR)
        error(a, $sformatf("read serial %0d beat %0d: rresp %0d on a legal burst", t.serial, n,
                           rresp));
      else begin
        int error_count;
        if (rresp == RESP_SLVERR) slverr_beats++;
        error_count = yl2_ref_errors();
        yl2_io_read_check(longint'(a), rdata, int'(lanes), int'(rresp == RESP_SLVERR), t.accepted);
        if (yl2_ref_errors() != error_count)
          $display("  I/O read serial %0d ID %0d addr %h len %0d size %0d burst %0d accepted %0d, beat %0d at %h",
                   t.serial, t.id, t.addr, t.len, t.size, t.burst, t.accepted, n, a);
      end
    end

    t.beats++;
    if (rlast || t.beats > int'(t.len)) begin
      foreach (reads_open[i]) if (i < found && reads_open[i].id != t.id) overtaken++;
      reads_open.delete(found);
      reads_in_flight--;
      reads_done++;
      keep_done(t);
    end
  endfunction

  // write response against the head write of its ID
  function automatic void take_b();
    io_txn t;
    int found;
    logic [1:0] want;
    found = -1;
    foreach (writes_open[i])
    if (writes_open[i].id == bid) begin
      found = i;
      break;
    end
    if (found < 0) begin
      error('0, $sformatf("B with ID %0d and no accepted write outstanding on that ID", bid));
      return;
    end
    t = writes_open[found];
    if (!t.data_sent || t.data_cycle >= cycle)
      error(t.addr, $sformatf("write serial %0d: B before its last data beat was accepted",
                              t.serial));
    want = IOP_EN == 0 ? RESP_DECERR : t.illegal ? RESP_SLVERR : RESP_OKAY;
    if (bresp != want)
      error(t.addr, $sformatf("write serial %0d ID %0d: bresp %0d, expected %0d", t.serial, bid,
                              bresp, want));
    for (int i = 0; i < t.lines.size(); i++) yl2_io_write_commit(longint'(t.lines[i]), t.slots[i]);
    t.resp.push_back(bresp);
    foreach (writes_open[i]) if (i < found && writes_open[i].id != t.id) overtaken++;
    writes_open.delete(found);
    writes_in_flight--;
    writes_done++;
    keep_done(t);
  endfunction

  function automatic void accept_aw();
    io_txn t;
    t = aw_queue.pop_front();
    t.accepted = cycle;
    for (int i = 0; i < t.lines.size(); i++)
      t.slots.push_back(yl2_io_write_open(longint'(t.lines[i]), t.line_data[i], t.line_mask[i]));
    writes_open.push_back(t);
  endfunction

  function automatic void accept_w();
    io_txn t;
    t = w_order[0];
    w_beats++;
    w_bytes += longint'(popcount(wstrb));
    t.beats++;
    if (t.beats > int'(t.len)) begin
      t.data_sent = 1'b1;
      t.data_cycle = cycle;
      void'(w_order.pop_front());
    end
  endfunction

  function automatic bit idle();
    return commands.size() == 0 && ar_queue.size() == 0 && aw_queue.size() == 0 &&
        w_order.size() == 0 && reads_open.size() == 0 && writes_open.size() == 0;
  endfunction

  function automatic void clear_stats();
    r_beats = 0;
    w_beats = 0;
    r_bytes = 0;
    w_bytes = 0;
    reads_done = 0;
    writes_done = 0;
    overtaken = 0;
    slverr_beats = 0;
  endfunction

  function automatic void report();
    $display("  I/O port: %0d reads, %0d writes, %0d R beats, %0d W beats, %0d SLVERR beats, %0d completions overtook an older one of another ID",
             reads_done, writes_done, r_beats, w_beats, slverr_beats, overtaken);
  endfunction

  function automatic void dump();
    foreach (reads_open[i])
    $display("  I/O read serial %0d ID %0d addr %h len %0d size %0d burst %0d accepted %0d, %0d beats",
             reads_open[i].serial, reads_open[i].id, reads_open[i].addr, reads_open[i].len,
             reads_open[i].size, reads_open[i].burst, reads_open[i].accepted, reads_open[i].beats);
    foreach (writes_open[i])
    $display("  I/O write serial %0d ID %0d addr %h len %0d size %0d burst %0d accepted %0d, data %0d",
             writes_open[i].serial, writes_open[i].id, writes_open[i].addr, writes_open[i].len,
             writes_open[i].size, writes_open[i].burst, writes_open[i].accepted,
             writes_open[i].data_sent);
    $display("  I/O port: %0d commands, %0d AR and %0d AW waiting, %0d writes with data to send",
             commands.size(), ar_queue.size(), aw_queue.size(), w_order.size());
  endfunction

  function automatic void check_hang();
    longint oldest;
    if (hang_reported) return;
    oldest = cycle;
    foreach (reads_open[i]) if (reads_open[i].issued < oldest) oldest = reads_open[i].issued;
    foreach (writes_open[i]) if (writes_open[i].issued < oldest) oldest = writes_open[i].issued;
    if (ar_queue.size() > 0 && ar_queue[0].issued < oldest) oldest = ar_queue[0].issued;
    if (aw_queue.size() > 0 && aw_queue[0].issued < oldest) oldest = aw_queue[0].issued;
    if (cycle - oldest > longint'(hang_limit)) begin
      hang_reported = 1'b1;
      error('0, $sformatf("I/O transaction outstanding for more than %0d cycles", hang_limit));
      dump();
    end
  endfunction

  // directed commands pushed during a reset wait for the release
  function automatic void reset_model();
    ar_queue.delete();
    aw_queue.delete();
    w_order.delete();
    reads_open.delete();
    writes_open.delete();
    reads_in_flight = 0;
    writes_in_flight = 0;
    ar_shown = 1'b0;
    aw_shown = 1'b0;
    w_shown = 1'b0;
    r_stalled = 1'b0;
    b_stalled = 1'b0;
    hang_reported = 1'b0;
    rng_state = 64'h2545_F491_4F6C_DD1D ^ (longint'(seed) << 12) ^ 64'd8;
  endfunction

  initial begin
    serial_next = 0;
    word_sequence = 0;
    reset_model();
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_model();
      awid <= '0;
      awaddr <= '0;
      awlen <= '0;
      awsize <= '0;
      awburst <= '0;
      awvalid <= 1'b0;
      wdata <= '0;
      wstrb <= '0;
      wlast <= 1'b0;
      wvalid <= 1'b0;
      bready <= 1'b0;
      arid <= '0;
      araddr <= '0;
      arlen <= '0;
      arsize <= '0;
      arburst <= '0;
      arvalid <= 1'b0;
      rready <= 1'b0;
      busy <= 1'b0;
    end else begin
      // held responses keep their fields
      if (r_stalled && (!rvalid || rid != r_last_id || rdata != r_last_data ||
                        rresp != r_last_resp || rlast != r_last_last))
        error('0, "R beat changed or dropped while rready was low");
      if (b_stalled && (!bvalid || bid != b_last_id || bresp != b_last_resp))
        error('0, "B changed or dropped while bready was low");
      r_stalled = rvalid && !rready;
      b_stalled = bvalid && !bready;
      r_last_id = rid;
      r_last_data = rdata;
      r_last_resp = rresp;
      r_last_last = rlast;
      b_last_id = bid;
      b_last_resp = bresp;

      // responses first, so a response in the cycle of its own request is seen
      if (rvalid && rready) take_r();
      if (bvalid && bready) take_b();

      if (arvalid && arready) begin
        io_txn t;
        t = ar_queue.pop_front();
        t.accepted = cycle;
        reads_open.push_back(t);
        ar_shown = 1'b0;
      end
      if (awvalid && awready) begin
        accept_aw();
        aw_shown = 1'b0;
      end
      if (wvalid && wready) begin
        accept_w();
        w_shown = 1'b0;
      end

      // stimulus
      if (random_on && commands.size() == 0 && chance(issue_pct)) random_txn();
      issue_commands();
      check_hang();

      // outputs for the next cycle
      if (!ar_shown && ar_queue.size() > 0 && chance(ar_pct)) ar_shown = 1'b1;
      if (!aw_shown && aw_queue.size() > 0 && chance(aw_pct)) aw_shown = 1'b1;
      if (!w_shown && w_order.size() > 0 && chance(w_pct)) w_shown = 1'b1;
      arvalid <= ar_shown;
      if (ar_shown) begin
        arid <= ar_queue[0].id;
        araddr <= ar_queue[0].addr;
        arlen <= ar_queue[0].len;
        arsize <= ar_queue[0].size;
        arburst <= ar_queue[0].burst;
      end
      awvalid <= aw_shown;
      if (aw_shown) begin
        awid <= aw_queue[0].id;
        awaddr <= aw_queue[0].addr;
        awlen <= aw_queue[0].len;
        awsize <= aw_queue[0].size;
        awburst <= aw_queue[0].burst;
      end
      wvalid <= w_shown;
      if (w_shown) begin
        wdata <= w_order[0].beat_data[w_order[0].beats];
        wstrb <= w_order[0].beat_strb[w_order[0].beats];
        wlast <= w_order[0].beats == int'(w_order[0].len);
      end
      rready <= chance(rready_pct);
      bready <= chance(bready_pct);
      busy <= !idle();
    end
  end

endmodule
