module tb_data;

  parameter int SETS = 32;
  parameter int AMO_EN = 1;

  localparam int SW = $clog2(SETS);
  localparam int LINES = SETS * 16;
  localparam int BEATS = LINES * 2;
  localparam int CODE_W = 312;
  localparam int HDR_W = 53;
  localparam int WATCHDOG = 400000;

  logic clk;
  logic rst_n;

  logic tp_dreq_valid_t4;
  logic [2:0] tp_dreq_op_t4;
  logic [SW-1:0] tp_dreq_set_t4;
  logic [3:0] tp_dreq_way_t4;
  logic [511:0] tp_dreq_data_t4;
  logic [63:0] tp_dreq_mask_t4;
  logic [1:0] tp_dreq_poison_t4;
  logic [HDR_W-1:0] tp_dreq_gnt_hdr_t4;
  logic [3:0] tp_dreq_wb_idx_t4;
  logic [3:0] tp_dreq_amo_op_t4;
  logic tp_dreq_amo_size_t4;
  logic [5:0] tp_dreq_amo_offset_t4;
  logic dt_hold;
  logic ms_fill_valid;
  logic [SW-1:0] ms_fill_set;
  logic [3:0] ms_fill_way;
  logic ms_fill_beat;
  logic [255:0] ms_fill_data;
  logic ms_fill_poison;
  logic ms_fill_write;
  logic ms_fill_forward;
  logic [HDR_W-1:0] ms_fill_gnt_hdr;
  logic ms_dreq_valid;
  logic dt_ms_ready;
  logic [SW-1:0] ms_dreq_set;
  logic [3:0] ms_dreq_way;
  logic [HDR_W-1:0] ms_dreq_gnt_hdr;
  logic sn_sdata_valid;
  logic [SW-1:0] sn_sdata_set;
  logic [3:0] sn_sdata_way;
  logic sn_sdata_beat;
  logic [255:0] sn_sdata_data;
  logic sn_sdata_poison;
  logic sn_sdata_forward;
  logic [HDR_W-1:0] sn_sdata_gnt_hdr;
  logic dt_sdata_free;
  logic dt_wb_valid;
  logic [3:0] dt_wb_idx;
  logic dt_wb_beat;
  logic [255:0] dt_wb_data;
  logic dt_wb_poison;
  logic dt_gntd_valid;
  logic [HDR_W-1:0] dt_gntd_hdr;
  logic [255:0] dt_gntd_data;
  logic dt_gntd_poison;
  logic dt_gntd_last;
  logic dt_err_valid;
  logic dt_err_uncorrectable;
  logic [SW-1:0] dt_err_set;
  logic [3:0] dt_err_way;
  logic dt_err_beat;
  logic [6:0] dt_err_syndrome;
  logic [39-SW:0] dt_err_line_high;
  logic [1:0] dt_err_line_bank;

  yl2_data #(
      .SETS  (SETS),
      .AMO_EN(AMO_EN)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tp_dreq_valid_t4(tp_dreq_valid_t4),
      .tp_dreq_op_t4(tp_dreq_op_t4),
      .tp_dreq_line_t4(42'({tp_dreq_set_t4, 2'b00})),
      .tp_dreq_set_t4(tp_dreq_set_t4),
      .tp_dreq_way_t4(tp_dreq_way_t4),
      .tp_dreq_data_t4(tp_dreq_data_t4),
      .tp_dreq_mask_t4(tp_dreq_mask_t4),
      .tp_dreq_poison_t4(tp_dreq_poison_t4),
      .tp_dreq_gnt_hdr_t4(tp_dreq_gnt_hdr_t4),
      .tp_dreq_wb_idx_t4(tp_dreq_wb_idx_t4),
      .tp_dreq_amo_op_t4(tp_dreq_amo_op_t4),
      .tp_dreq_amo_size_t4(tp_dreq_amo_size_t4),
      .tp_dreq_amo_offset_t4(tp_dreq_amo_offset_t4),
      .dt_hold(dt_hold),
      .ms_fill_valid(ms_fill_valid),
      .ms_fill_set(ms_fill_set),
      .ms_fill_way(ms_fill_way),
      .ms_fill_beat(ms_fill_beat),
      .ms_fill_data(ms_fill_data),
      .ms_fill_poison(ms_fill_poison),
      .ms_fill_write(ms_fill_write),
      .ms_fill_forward(ms_fill_forward),
      .ms_fill_gnt_hdr(ms_fill_gnt_hdr),
      .ms_dreq_valid(ms_dreq_valid),
      .dt_ms_ready(dt_ms_ready),
      .ms_dreq_line(42'({ms_dreq_set, 2'b00})),
      .ms_dreq_set(ms_dreq_set),
      .ms_dreq_way(ms_dreq_way),
      .ms_dreq_gnt_hdr(ms_dreq_gnt_hdr),
      .sn_sdata_valid(sn_sdata_valid),
      .sn_sdata_set(sn_sdata_set),
      .sn_sdata_way(sn_sdata_way),
      .sn_sdata_beat(sn_sdata_beat),
      .sn_sdata_data(sn_sdata_data),
      .sn_sdata_poison(sn_sdata_poison),
      .sn_sdata_forward(sn_sdata_forward),
      .sn_sdata_gnt_hdr(sn_sdata_gnt_hdr),
      .dt_sdata_free(dt_sdata_free),
      .dt_fill_free(),
      .dt_wb_valid(dt_wb_valid),
      .dt_wb_idx(dt_wb_idx),
      .dt_wb_beat(dt_wb_beat),
      .dt_wb_data(dt_wb_data),
      .dt_wb_poison(dt_wb_poison),
      .dt_gntd_valid(dt_gntd_valid),
      .dt_gntd_hdr(dt_gntd_hdr),
      .dt_gntd_data(dt_gntd_data),
      .dt_gntd_poison(dt_gntd_poison),
      .dt_gntd_last(dt_gntd_last),
      .dt_err_valid(dt_err_valid),
      .dt_err_uncorrectable(dt_err_uncorrectable),
      .dt_err_line({dt_err_line_high, dt_err_set, dt_err_line_bank}),
      .dt_err_way(dt_err_way),
      .dt_err_beat(dt_err_beat),
      .dt_err_syndrome(dt_err_syndrome),
      .dt_evt_corr(),
      .dt_evt_uncorr()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // reference code: Hsiao (39,32), data columns are the odd-weight vectors of
  // weight three and up in order of weight and value, check columns are unit
  // vectors, a poisoned word has its check bits inverted

  logic [6:0] columns[32];

  function automatic void build_columns();
    int col = 0;
    for (int weight = 3; weight <= 7; weight += 2) begin
      for (int value = 1; value < 127; value++) begin
        if ($countones(value) == weight && col < 32) begin
          columns[col] = 7'(value);
          col++;
        end
      end
    end
  endfunction

  function automatic logic [6:0] code_column(int position);
    return position < 32 ? columns[position] : 7'(1 << (position - 32));
  endfunction

  function automatic logic [6:0] check_of(logic [31:0] word);
    logic [6:0] check = '0;
    for (int i = 0; i < 32; i++) if (word[i]) check ^= columns[i];
    return check;
  endfunction

  function automatic logic [CODE_W-1:0] encode_beat(logic [255:0] data, logic [7:0] poison);
    logic [CODE_W-1:0] row;
    for (int w = 0; w < 8; w++) begin
      row[w*39+:32]   = data[w*32+:32];
      row[w*39+32+:7] = check_of(data[w*32+:32]) ^ {7{poison[w]}};
    end
    return row;
  endfunction

  // ---------------------------------------------------------------------------
  // back door

  function automatic int row_of(int set, int way, int beat);
    return ((set >> 2) * 16 + way) * 2 + beat;
  endfunction

  function automatic int key_of(int set, int way, int beat);
    return (set * 16 + way) * 2 + beat;
  endfunction

  function automatic logic [CODE_W-1:0] backdoor_read(int key);
    int set = key / 32;
    int row = row_of(set, (key / 2) % 16, key % 2);
    case (set % 4)
      0: return dut.gen_sub[0].u_ram.mem[row];
      1: return dut.gen_sub[1].u_ram.mem[row];
      2: return dut.gen_sub[2].u_ram.mem[row];
      default: return dut.gen_sub[3].u_ram.mem[row];
    endcase
  endfunction

  task automatic backdoor_write(int key, logic [CODE_W-1:0] value);
    int set = key / 32;
    int row = row_of(set, (key / 2) % 16, key % 2);
    case (set % 4)
      0: dut.gen_sub[0].u_ram.mem[row] = value;
      1: dut.gen_sub[1].u_ram.mem[row] = value;
      2: dut.gen_sub[2].u_ram.mem[row] = value;
      default: dut.gen_sub[3].u_ram.mem[row] = value;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // golden array and expectations

  // a beat is poisoned when any of its words is
  logic [255:0] gold_data[BEATS];
  logic [7:0] gold_words[BEATS];
  bit gold_poison[BEATS];

  typedef struct {
    bit double_err;
    logic [6:0] syndrome;
    logic [CODE_W-1:0] raw;
    bit touched;
    bit read_seen;
    bit reported;
  } inject_t;
  inject_t injected[int];
  int inject_keys[$];

  typedef struct {
    logic [255:0] data0;
    logic [255:0] data1;
    bit poison0;
    bit poison1;
    bit have0;
    bit have1;
    int born;
  } line_t;
  line_t exp_gnt[longint];
  line_t exp_wb[int];
  bit wb_busy[16];

  int errors;
  int cycle;
  longint hdr_counter;
  int grants_seen;
  int wb_seen;
  int errs_seen;
  int lane_beats;
  int first_beat_cycle[longint];
  int issue_cycle[longint];

  task automatic fail(string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
    if (errors > 20) begin
      $display("FAIL too many errors");
      $fatal(1);
    end
  endtask

  // Words with two flipped bits against the model keep their raw data and become
  // poisoned, words with one are corrected and the rest of the beat is untouched.
  function automatic void model_read(int key, output logic [255:0] data, output bit poison);
    if (injected.exists(key) && !injected[key].touched) begin
      logic [CODE_W-1:0] clean = encode_beat(gold_data[key], gold_words[key]);
      injected[key].read_seen = 1;
      injected[key].touched   = 1;
      for (int w = 0; w < 8; w++) begin
        if ($countones(injected[key].raw[w*39+:39] ^ clean[w*39+:39]) == 2) begin
          gold_data[key][w*32+:32] = injected[key].raw[w*39+:32];
          gold_words[key][w] = 1;
        end
      end
      gold_poison[key] = |gold_words[key];
    end
    data   = gold_data[key];
    poison = gold_poison[key];
  endfunction

  function automatic void model_write(int key, logic [255:0] data, logic [7:0] poison);
    if (injected.exists(key)) injected[key].touched = 1;
    gold_data[key]   = data;
    gold_words[key]  = poison;
    gold_poison[key] = |poison;
  endfunction

  function automatic logic [255:0] amo_reference(logic [255:0] old, logic [255:0] operand, int op,
                                                 bit size, int offset);
    int lane_byte = offset % 32;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] r;
    logic [255:0] result = old;
    if (size) begin
      a = old[lane_byte*8+:64];
      b = operand[lane_byte*8+:64];
    end else begin
      a = {32'd0, old[lane_byte*8+:32]};
      b = {32'd0, operand[lane_byte*8+:32]};
    end
    case (op)
      0: r = b;
      1: r = a + b;
      2: r = a & b;
      3: r = a | b;
      4: r = a ^ b;
      5:
      r = size ?
          (($signed(a) < $signed(b)) ? a : b) : (($signed(a[31:0]) < $signed(b[31:0])) ? a : b);
      6:
      r = size ?
          (($signed(a) > $signed(b)) ? a : b) : (($signed(a[31:0]) > $signed(b[31:0])) ? a : b);
      7: r = size ? ((a < b) ? a : b) : ((a[31:0] < b[31:0]) ? a : b);
      default: r = size ? ((a > b) ? a : b) : ((a[31:0] > b[31:0]) ? a : b);
    endcase
    if (size) result[lane_byte*8+:64] = r;
    else result[lane_byte*8+:32] = r[31:0];
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // stimulus records

  typedef struct {
    bit valid;
    int op;
    int set;
    int way;
    logic [511:0] data;
    logic [63:0] mask;
    logic [1:0] poison;
    longint hdr;
    int wb_idx;
    int amo_op;
    bit amo_size;
    int amo_offset;
  } t4_t;

  typedef struct {
    int set;
    int way;
    bit write;
    bit forward;
    longint hdr;
    logic [255:0] data0;
    logic [255:0] data1;
    bit poison0;
    bit poison1;
    bit sent0;
    bit sent1;
    bit first;
  } fill_t;

  int last_request[int];
  typedef struct {
    int due;
    fill_t line;
  } delayed_t;
  delayed_t delayed_fills[$];
  t4_t directed_t4;
  fill_t directed_fill[$];
  fill_t directed_snoop[$];
  fill_t fills[$];
  fill_t snoop_line;
  bit snoop_active;
  int snoop_credits;
  bit ms_pending;
  int ms_set;
  int ms_way;
  longint ms_hdr;
  bit directed_ms;
  int directed_ms_set;
  int directed_ms_way;

  // knobs
  bit traffic;
  int p_t4;
  int p_ms;
  int p_fill;
  int p_fill_new;
  int p_snoop;
  int p_hot;
  int p_target;
  int p_poison;
  int w_read;
  int w_victim;
  int w_write;
  int w_atomic;
  bit only_sub0;
  int hot_sets[3];
  int hot_ways;
  bit hold_history[$];

  // a request at T4 left T0 four cycles earlier, when the hold was sampled
  function automatic bit t4_permitted();
    return hold_history.size() < 5 || !hold_history[hold_history.size()-5];
  endfunction

  function automatic bit t4_permitted_next();
    return hold_history.size() < 4 || !hold_history[hold_history.size()-4];
  endfunction

  function automatic logic [255:0] random_beat();
    logic [255:0] value;
    for (int i = 0; i < 8; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic void pick_location(output int set, output int way);
    int roll = $urandom_range(99);
    if (roll < p_target && inject_keys.size() > 0) begin
      int key = inject_keys[$urandom_range(inject_keys.size()-1)];
      set = key / 32;
      way = (key / 2) % 16;
    end else if (roll < p_target + p_hot) begin
      set = hot_sets[$urandom_range(2)];
      way = $urandom_range(hot_ways - 1);
    end else begin
      set = $urandom_range(SETS - 1);
      way = $urandom_range(15);
    end
    if (only_sub0) set = set & ~3;
  endfunction

  // a miss entry keeps requests away from its line until the fill is written
  function automatic bit fill_pending(int set, int way);
    foreach (fills[i]) if (fills[i].write && fills[i].set == set && fills[i].way == way) return 1;
    foreach (directed_fill[i])
    if (directed_fill[i].write && directed_fill[i].set == set && directed_fill[i].way == way)
      return 1;
    foreach (delayed_fills[i])
    if (delayed_fills[i].line.set == set && delayed_fills[i].line.way == way) return 1;
    return 0;
  endfunction

  function automatic int free_wb();
    int candidates[$];
    for (int i = 0; i < 16; i++) if (!wb_busy[i]) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic t4_t random_t4();
    t4_t r;
    int  roll = $urandom_range(w_read + w_victim + w_write + w_atomic - 1);
    r.valid = 1;
    if (roll < w_read) r.op = 0;
    else if (roll < w_read + w_victim) r.op = 1;
    else if (roll < w_read + w_victim + w_write) r.op = 2;
    else r.op = 3;
    if (r.op == 3 && AMO_EN == 0) r.op = 2;
    r.wb_idx = free_wb();
    if (r.op == 1 && r.wb_idx < 0) r.op = 0;
    for (int attempt = 0; attempt < 8; attempt++) begin
      pick_location(r.set, r.way);
      if (!fill_pending(r.set, r.way)) break;
    end
    if (fill_pending(r.set, r.way)) r.valid = 0;
    r.data = {random_beat(), random_beat()};
    case ($urandom_range(
        5
    ))
      0: r.mask = '1;
      1: r.mask = {32'd0, 32'hffff_ffff};
      2: r.mask = {32'hffff_ffff, 32'd0};
      3: r.mask = {$urandom, $urandom};
      4: r.mask = {32'd0, $urandom};
      default: r.mask = {$urandom & $urandom, $urandom | $urandom};
    endcase
    r.poison = {$urandom_range(99) < p_poison, $urandom_range(99) < p_poison};
    r.hdr = ++hdr_counter;
    r.amo_op = $urandom_range(8);
    r.amo_size = $urandom_range(1);
    r.amo_offset = r.amo_size ? $urandom_range(7) * 8 : $urandom_range(15) * 4;
    if (r.op == 3)
      r.poison = {$urandom_range(99) < p_poison / 4, $urandom_range(99) < p_poison / 4};
    return r;
  endfunction

  function automatic fill_t random_line(bit snoop);
    fill_t f;
    bit clash;
    f.write   = snoop ? 1'b1 : ($urandom_range(3) != 0);
    f.forward = snoop ? $urandom_range(1) : (!f.write || $urandom_range(1));
    for (int attempt = 0; attempt < 32; attempt++) begin
      int saved_hot = p_hot;
      int line_index;
      clash = 0;
      if (!snoop) p_hot = 0;
      pick_location(f.set, f.way);
      p_hot = saved_hot;
      line_index = f.set * 16 + f.way;
      if (snoop && fill_pending(f.set, f.way)) clash = 1;
      if (!snoop && f.write) begin
        foreach (fills[i])
        if (fills[i].write && fills[i].set == f.set && fills[i].way == f.way) clash = 1;
        if (attempt < 31 && last_request.exists(
                line_index
            ) && cycle - last_request[line_index] < 64)
          clash = 1;
      end
      if (!clash) break;
    end
    if (clash && !snoop) f.write = 0;
    f.hdr = ++hdr_counter;
    f.data0 = random_beat();
    f.data1 = random_beat();
    f.poison0 = $urandom_range(99) < p_poison;
    f.poison1 = $urandom_range(99) < p_poison;
    f.sent0 = 0;
    f.sent1 = 0;
    f.first = snoop ? 1'b0 : ($urandom_range(7) == 0);
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // drivers

  task automatic drive_t4(t4_t r);
    tp_dreq_valid_t4 = 1;
    tp_dreq_op_t4 = 3'(r.op);
    tp_dreq_set_t4 = SW'(r.set);
    tp_dreq_way_t4 = 4'(r.way);
    tp_dreq_data_t4 = r.data;
    tp_dreq_mask_t4 = r.mask;
    tp_dreq_poison_t4 = r.poison;
    tp_dreq_gnt_hdr_t4 = HDR_W'(r.hdr);
    tp_dreq_wb_idx_t4 = 4'(r.wb_idx);
    tp_dreq_amo_op_t4 = 4'(r.amo_op);
    tp_dreq_amo_size_t4 = r.amo_size;
    tp_dreq_amo_offset_t4 = 6'(r.amo_offset);
  endtask

  task automatic drive_fill_beat(inout fill_t f);
    bit beat = f.sent0 ? 1'b1 : f.sent1 ? 1'b0 : f.first;
    ms_fill_valid = 1;
    ms_fill_set = SW'(f.set);
    ms_fill_way = 4'(f.way);
    ms_fill_beat = beat;
    ms_fill_data = beat ? f.data1 : f.data0;
    ms_fill_poison = beat ? f.poison1 : f.poison0;
    ms_fill_write = f.write;
    ms_fill_forward = f.forward;
    ms_fill_gnt_hdr = HDR_W'(f.hdr);
    if (beat) f.sent1 = 1;
    else f.sent0 = 1;
  endtask

  task automatic drive_snoop_beat(inout fill_t f);
    bit beat = f.sent0;
    sn_sdata_valid = 1;
    sn_sdata_set = SW'(f.set);
    sn_sdata_way = 4'(f.way);
    sn_sdata_beat = beat;
    sn_sdata_data = beat ? f.data1 : f.data0;
    sn_sdata_poison = beat ? f.poison1 : f.poison0;
    sn_sdata_forward = f.forward;
    sn_sdata_gnt_hdr = HDR_W'(f.hdr);
    if (beat) f.sent1 = 1;
    else f.sent0 = 1;
  endtask

  task automatic clear_inputs();
    tp_dreq_valid_t4 = 0;
    tp_dreq_op_t4 = '0;
    ms_fill_valid = 0;
    sn_sdata_valid = 0;
    ms_fill_write = 0;
    ms_fill_forward = 0;
    sn_sdata_forward = 0;
  endtask

  // ---------------------------------------------------------------------------
  // model updates for what the design takes at the coming edge

  function automatic void expect_line(ref line_t line, input int key0, input int key1);
    logic [255:0] data;
    bit poison;
    model_read(key0, data, poison);
    line.data0   = data;
    line.poison0 = poison;
    model_read(key1, data, poison);
    line.data1   = data;
    line.poison1 = poison;
    line.have0   = 1;
    line.have1   = 1;
  endfunction

  task automatic apply_t4();
    int key0 = key_of(int'(tp_dreq_set_t4), int'(tp_dreq_way_t4), 0);
    int key1 = key0 + 1;
    longint hdr = longint'(tp_dreq_gnt_hdr_t4);
    line_t line;
    line.born = cycle;
    last_request[key0/2] = cycle;
    if (traffic && tp_dreq_op_t4 == 3'd1 && delayed_fills.size() < 2 && $urandom_range(
            99
        ) < 15) begin
      delayed_t follow;
      follow.due = cycle + 8 + $urandom_range(22);
      follow.line = random_line(0);
      follow.line.set = int'(tp_dreq_set_t4);
      follow.line.way = int'(tp_dreq_way_t4);
      follow.line.write = 1;
      delayed_fills.push_back(follow);
    end
    case (tp_dreq_op_t4)
      3'd0: begin
        expect_line(line, key0, key1);
        exp_gnt[hdr] = line;
        issue_cycle[hdr] = cycle;
      end
      3'd1: begin
        expect_line(line, key0, key1);
        if (wb_busy[tp_dreq_wb_idx_t4]) fail("victim read on a busy writeback index");
        exp_wb[int'(tp_dreq_wb_idx_t4)] = line;
        wb_busy[tp_dreq_wb_idx_t4] = 1;
      end
      3'd2: begin
        for (int b = 0; b < 2; b++) begin
          logic [ 31:0] mask = tp_dreq_mask_t4[b*32+:32];
          logic [255:0] data = tp_dreq_data_t4[b*256+:256];
          if (mask == '1) begin
            model_write(key0 + b, data, {8{tp_dreq_poison_t4[b]}});
          end else if (mask != '0) begin
            logic [255:0] old;
            bit old_poison;
            model_read(key0 + b, old, old_poison);
            for (int i = 0; i < 32; i++) if (mask[i]) old[i*8+:8] = data[i*8+:8];
            model_write(key0 + b, old, gold_words[key0+b] | {8{tp_dreq_poison_t4[b]}});
          end
        end
      end
      3'd4: begin
        // a scrub sends nothing, and an uncorrectable beat stays poisoned in the array
        expect_line(line, key0, key1);
      end
      default: begin
        int ab = int'(tp_dreq_amo_offset_t4[5]);
        expect_line(line, key0, key1);
        exp_gnt[hdr] = line;
        issue_cycle[hdr] = cycle;
        if (!(ab ? line.poison1 : line.poison0)) begin
          model_write(key0 + ab, amo_reference(
                      ab ? line.data1 : line.data0,
                      tp_dreq_data_t4[ab*256+:256],
                      int'(tp_dreq_amo_op_t4),
                      tp_dreq_amo_size_t4,
                      int'(tp_dreq_amo_offset_t4)
                      ), {8{tp_dreq_poison_t4[ab]}});
        end
      end
    endcase
  endtask

  task automatic apply_ms();
    line_t line;
    int key0 = key_of(int'(ms_dreq_set), int'(ms_dreq_way), 0);
    line.born = cycle;
    last_request[key0/2] = cycle;
    expect_line(line, key0, key0 + 1);
    exp_gnt[longint'(ms_dreq_gnt_hdr)] = line;
  endtask

  task automatic apply_line_beat(bit write, bit forward, int set, int way, bit beat,
                                 logic [255:0] data, bit poison, longint hdr);
    if (write) model_write(key_of(set, way, int'(beat)), data, {8{poison}});
    if (forward) begin
      line_t line;
      if (exp_gnt.exists(hdr)) line = exp_gnt[hdr];
      else begin
        line = '{default: 0};
        line.born = cycle;
      end
      if (beat) begin
        line.data1   = data;
        line.poison1 = poison;
        line.have1   = 1;
      end else begin
        line.data0   = data;
        line.poison0 = poison;
        line.have0   = 1;
      end
      exp_gnt[hdr] = line;
    end
  endtask

  // ---------------------------------------------------------------------------
  // output checks, sampled in the middle of the cycle

  bit lane_open;
  longint lane_hdr;
  logic [255:0] lane_data0;
  bit lane_poison0;
  bit wb_got[16][2];

  task automatic monitor();
    if (dt_gntd_valid) begin
      lane_beats++;
      if (!dt_gntd_last) begin
        if (lane_open) fail("grant beat 0 while a grant is open");
        lane_open = 1;
        lane_hdr = longint'(dt_gntd_hdr);
        lane_data0 = dt_gntd_data;
        lane_poison0 = dt_gntd_poison;
        if (!first_beat_cycle.exists(lane_hdr)) first_beat_cycle[lane_hdr] = cycle;
      end else begin
        longint hdr = longint'(dt_gntd_hdr);
        if (!lane_open || hdr != lane_hdr)
          fail($sformatf("grant beat 1 without its beat 0, hdr %0d", hdr));
        lane_open = 0;
        grants_seen++;
        if (!exp_gnt.exists(hdr)) begin
          fail($sformatf("unexpected grant hdr %0d", hdr));
        end else begin
          line_t line = exp_gnt[hdr];
          if (!line.have0 || !line.have1)
            fail($sformatf("grant %0d sent before both beats arrived", hdr));
          if (lane_poison0 !== line.poison0 || dt_gntd_poison !== line.poison1)
            fail($sformatf(
                 "grant %0d poison %0b%0b, expected %0b%0b",
                 hdr,
                 dt_gntd_poison,
                 lane_poison0,
                 line.poison1,
                 line.poison0
                 ));
          if (lane_data0 !== line.data0) fail($sformatf("grant %0d beat 0 data mismatch", hdr));
          if (dt_gntd_data !== line.data1) fail($sformatf("grant %0d beat 1 data mismatch", hdr));
          exp_gnt.delete(hdr);
        end
      end
    end else if (lane_open) begin
      fail("grant beat 1 missing");
      lane_open = 0;
    end

    if (dt_wb_valid) begin
      int idx = int'(dt_wb_idx);
      int beat = int'(dt_wb_beat);
      wb_seen++;
      if (!exp_wb.exists(idx) || wb_got[idx][beat]) begin
        fail($sformatf("unexpected victim beat idx %0d beat %0d", idx, beat));
      end else begin
        line_t line = exp_wb[idx];
        if ((beat ? line.data1 : line.data0) !== dt_wb_data ||
            (beat ? line.poison1 : line.poison0) !== dt_wb_poison)
          fail($sformatf("victim idx %0d beat %0d mismatch", idx, beat));
        wb_got[idx][beat] = 1;
        if (wb_got[idx][0] && wb_got[idx][1]) begin
          exp_wb.delete(idx);
          wb_got[idx][0] = 0;
          wb_got[idx][1] = 0;
          wb_busy[idx]   = 0;
        end
      end
    end

    if (dt_err_valid) begin
      int key = key_of(int'(dt_err_set), int'(dt_err_way), int'(dt_err_beat));
      errs_seen++;
      if (!injected.exists(key)) begin
        fail($sformatf(
             "error report for set %0d way %0d beat %0d without an injection",
             dt_err_set,
             dt_err_way,
             dt_err_beat
             ));
      end else begin
        if (dt_err_uncorrectable !== injected[key].double_err)
          fail($sformatf(
               "error report for key %0d: uncorrectable %0b, expected %0b",
               key,
               dt_err_uncorrectable,
               injected[key].double_err
               ));
        if (dt_err_syndrome !== injected[key].syndrome)
          fail($sformatf(
               "error report for key %0d: syndrome %h, expected %h",
               key,
               dt_err_syndrome,
               injected[key].syndrome
               ));
        injected[key].reported = 1;
      end
    end

    if (dt_sdata_free) snoop_credits++;
    if (snoop_credits > 4) fail("snoop data credit returned twice");
    hold_history.push_back(dt_hold);
    if (hold_history.size() > 8) void'(hold_history.pop_front());
  endtask

  // ---------------------------------------------------------------------------
  // one clock cycle

  // Every cycle's work runs in this one process. Test tasks only wait for it,
  // which keeps Verilator from inlining the whole cycle at every call site.
  bit running;
  always @(negedge clk) begin
    if (running) cycle_work();
  end

  task automatic step();
    @(negedge clk);
    #2;
  endtask

  task automatic cycle_work();
    bit t4_allowed;
    bit fill_now;
    bit snoop_now;
    int fill_index;

    cycle++;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1);
    end
    monitor();

    clear_inputs();
    t4_allowed = t4_permitted();

    // request at T4
    if (directed_t4.valid) begin
      if (!t4_allowed) fail("directed request issued under hold");
      drive_t4(directed_t4);
      directed_t4.valid = 0;
    end else if (traffic && t4_allowed && $urandom_range(99) < p_t4) begin
      t4_t r = random_t4();
      if (r.valid) drive_t4(r);
    end

    // mshr grant read, held until taken
    if (!ms_pending) begin
      if (directed_ms) begin
        ms_pending = 1;
        ms_set = directed_ms_set;
        ms_way = directed_ms_way;
        ms_hdr = ++hdr_counter;
        directed_ms = 0;
      end else if (traffic && $urandom_range(99) < p_ms) begin
        pick_location(ms_set, ms_way);
        ms_pending = !fill_pending(ms_set, ms_way);
        ms_hdr = ++hdr_counter;
      end
    end
    ms_dreq_valid = ms_pending;
    ms_dreq_set = SW'(ms_set);
    ms_dreq_way = 4'(ms_way);
    ms_dreq_gnt_hdr = HDR_W'(ms_hdr);

    // fills that follow a victim read of their way
    while (delayed_fills.size() > 0 && delayed_fills[0].due <= cycle) begin
      bit busy = 0;
      foreach (fills[i])
      if (fills[i].write && fills[i].set == delayed_fills[0].line.set &&
            fills[i].way == delayed_fills[0].line.way)
        busy = 1;
      if (busy) break;
      directed_fill.push_back(delayed_fills.pop_front().line);
    end

    // fill beats
    fill_now = 0;
    if (directed_fill.size() > 0) begin
      drive_fill_beat(directed_fill[0]);
      fill_now   = 1;
      fill_index = -1;
    end else begin
      if (traffic && fills.size() < 2 && $urandom_range(99) < p_fill_new)
        fills.push_back(random_line(0));
      if (fills.size() > 0 && (!traffic || $urandom_range(99) < p_fill)) begin
        fill_index = $urandom_range(fills.size() - 1);
        drive_fill_beat(fills[fill_index]);
        fill_now = 1;
      end
    end

    // snoop data
    snoop_now = 0;
    if (snoop_active) begin
      if (!traffic || $urandom_range(99) < 80) begin
        drive_snoop_beat(snoop_line);
        snoop_now = 1;
      end
    end else if (directed_snoop.size() > 0 && snoop_credits > 0) begin
      snoop_line   = directed_snoop.pop_front();
      snoop_active = 1;
      snoop_credits--;
      drive_snoop_beat(snoop_line);
      snoop_now = 1;
    end else if (traffic && snoop_credits > 0 && $urandom_range(99) < p_snoop) begin
      snoop_line   = random_line(1);
      snoop_active = 1;
      snoop_credits--;
      drive_snoop_beat(snoop_line);
      snoop_now = 1;
    end

    #1;

    // model order within a cycle: request, mshr read, fill, snoop data
    if (tp_dreq_valid_t4) apply_t4();
    if (ms_dreq_valid && dt_ms_ready) begin
      apply_ms();
      ms_pending = 0;
    end
    if (fill_now) begin
      apply_line_beat(ms_fill_write, ms_fill_forward, int'(ms_fill_set), int'(ms_fill_way),
                      ms_fill_beat, ms_fill_data, ms_fill_poison, longint'(ms_fill_gnt_hdr));
      if (fill_index < 0) begin
        if (directed_fill[0].sent0 && directed_fill[0].sent1) void'(directed_fill.pop_front());
      end else if (fills[fill_index].sent0 && fills[fill_index].sent1) begin
        fills.delete(fill_index);
      end
    end
    if (snoop_now) begin
      apply_line_beat(1'b1, sn_sdata_forward, int'(sn_sdata_set), int'(sn_sdata_way), sn_sdata_beat,
                      sn_sdata_data, sn_sdata_poison, longint'(sn_sdata_gnt_hdr));
      if (snoop_line.sent1) snoop_active = 0;
    end
  endtask

  task automatic idle(int count);
    repeat (count) step();
  endtask

  // ---------------------------------------------------------------------------
  // quiescence, array check and error injection

  task automatic drain();
    int quiet = 0;
    int start = cycle;
    traffic = 0;
    while (quiet < 40) begin
      step();
      if (fills.size() == 0 && directed_fill.size() == 0 && delayed_fills.size() == 0 && !snoop_active &&
          directed_snoop.size() == 0 && !ms_pending && exp_gnt.size() == 0 && exp_wb.size() == 0 &&
          !dt_gntd_valid && !dt_wb_valid && !dt_err_valid)
        quiet++;
      else quiet = 0;
      if (cycle - start > 20000) begin
        fail($sformatf(
             "drain stuck: %0d grants, %0d victim lines outstanding", exp_gnt.size(), exp_wb.size()
             ));
        foreach (exp_gnt[h]) $display("  grant %0d born %0d", h, exp_gnt[h].born);
        $display("FAIL");
        $fatal(1);
      end
    end
    if (dt_hold) fail("hold still asserted when idle");
    if (snoop_credits != 4) fail($sformatf("snoop credits %0d after drain", snoop_credits));
  endtask

  task automatic check_array();
    int mismatches = 0;
    for (int key = 0; key < BEATS; key++) begin
      logic [CODE_W-1:0] expected;
      logic [CODE_W-1:0] actual = backdoor_read(key);
      if (injected.exists(key) && !injected[key].touched) expected = injected[key].raw;
      else expected = encode_beat(gold_data[key], gold_words[key]);
      if (actual !== expected) begin
        mismatches++;
        if (mismatches <= 5)
          fail($sformatf(
               "array set %0d way %0d beat %0d differs from the model: %h, expected %h",
               key / 32,
               (key / 2) % 16,
               key % 2,
               actual,
               expected
               ));
      end
    end
    foreach (injected[key]) begin
      if (injected[key].read_seen && !injected[key].reported)
        fail($sformatf("injected error at key %0d was read but not reported", key));
    end
    begin
      int keep[$];
      foreach (injected[key]) if (injected[key].touched) keep.push_back(key);
      foreach (keep[i]) injected.delete(keep[i]);
      inject_keys.delete();
      foreach (injected[key]) inject_keys.push_back(key);
    end
  endtask

  task automatic inject(int count, int double_percent);
    for (int n = 0; n < count; n++) begin
      int key;
      int word;
      int first;
      int second;
      logic [CODE_W-1:0] raw;
      inject_t record;
      do key = $urandom_range(BEATS - 1); while (gold_poison[key] || injected.exists(key));
      if (only_sub0) key = key - (key / 32 % 4) * 32;
      if (gold_poison[key] || injected.exists(key)) continue;
      word = $urandom_range(7);
      first = $urandom_range(38);
      raw = backdoor_read(key);
      raw[word*39+first] = ~raw[word*39+first];
      record.double_err = $urandom_range(99) < double_percent;
      record.syndrome = code_column(first);
      if (record.double_err) begin
        do second = $urandom_range(38); while (second == first);
        raw[word*39+second] = ~raw[word*39+second];
        record.syndrome ^= code_column(second);
      end
      record.raw = raw;
      record.touched = 0;
      record.read_seen = 0;
      record.reported = 0;
      backdoor_write(key, raw);
      injected[key] = record;
      inject_keys.push_back(key);
    end
  endtask

  // ---------------------------------------------------------------------------
  // scenarios

  task automatic set_traffic(int t4, int ms, int fill, int snoop);
    p_t4 = t4;
    p_ms = ms;
    p_fill = fill;
    p_fill_new = fill / 2;
    p_snoop = snoop;
    traffic = 1;
  endtask

  task automatic issue(int op, int set, int way, logic [63:0] mask = '1, logic [1:0] poison = 2'b00,
                       int amo_op = 0, bit amo_size = 0, int amo_offset = 0);
    t4_t r;
    r.valid = 1;
    r.op = op;
    r.set = set;
    r.way = way;
    r.data = {random_beat(), random_beat()};
    r.mask = mask;
    r.poison = poison;
    r.hdr = ++hdr_counter;
    r.wb_idx = free_wb();
    r.amo_op = amo_op;
    r.amo_size = amo_size;
    r.amo_offset = amo_offset;
    if (op == 1 && r.wb_idx < 0) fail("no free writeback index for a directed victim read");
    while (!t4_permitted_next()) step();
    directed_t4 = r;
    step();
  endtask

  task automatic send_fill(int set, int way, bit write, bit forward, bit first = 0, bit poison = 0);
    fill_t f = random_line(0);
    f.set = set;
    f.way = way;
    f.write = write;
    f.forward = forward;
    f.first = first;
    f.poison0 = poison;
    f.poison1 = poison;
    directed_fill.push_back(f);
  endtask

  task automatic send_snoop(int set, int way, bit forward, bit poison = 0);
    fill_t f = random_line(1);
    f.set = set;
    f.way = way;
    f.forward = forward;
    f.poison0 = poison;
    f.poison1 = 0;
    directed_snoop.push_back(f);
  endtask

  task automatic random_rounds(int rounds, int length, int inject_count, int double_percent);
    for (int round = 0; round < rounds; round++) begin
      traffic = 1;
      idle(length);
      drain();
      check_array();
      if (inject_count > 0) inject(inject_count, double_percent);
    end
  endtask

  task automatic test_order();
    int hdr_before;

    // hit latency on an idle sub-bank
    issue(0, 5, 3);
    hdr_before = int'(hdr_counter);
    idle(6);
    if (!first_beat_cycle.exists(
            hdr_before
        ) || first_beat_cycle[hdr_before] - issue_cycle[hdr_before] != 2)
      fail("grant read on an idle sub-bank did not reach the lane two cycles after the request");
    drain();

    // victim read, then a fill of the same location 0 to 3 cycles later
    for (int gap = 0; gap < 4; gap++) begin
      issue(1, 6 + gap, 2);
      idle(gap);
      send_fill(6 + gap, 2, 1, $urandom_range(1));
      idle(2);
      issue(0, 6 + gap, 2);
    end
    drain();
    check_array();

    // victim read behind a queue, with the fill arriving while it waits
    for (int i = 0; i < 4; i++) issue(0, 8, i);
    issue(1, 8, 7);
    send_fill(8, 7, 1, 0, 1);
    idle(1);
    issue(0, 8, 7);
    drain();
    check_array();

    // write then read, partial and full
    issue(2, 9, 1, {$urandom, $urandom});
    issue(0, 9, 1);
    issue(2, 9, 1, '1);
    issue(0, 9, 1);
    issue(2, 9, 1, {32'h0, 32'hff00_ff00});
    directed_ms = 1;
    directed_ms_set = 9;
    directed_ms_way = 1;
    step();
    drain();
    check_array();

    // snoop data written, then a grant read from T4 and from an entry
    send_snoop(10, 4, 1);
    idle(1);
    issue(0, 10, 4);
    send_snoop(11, 5, 0);
    idle(1);
    directed_ms = 1;
    directed_ms_set = 11;
    directed_ms_way = 5;
    step();
    issue(2, 11, 5, {32'hffff, 32'h0});
    issue(0, 11, 5);
    drain();
    check_array();

    // fill written, then a grant read from the array by the entry
    send_fill(12, 9, 1, 0);
    idle(2);
    directed_ms = 1;
    directed_ms_set = 12;
    directed_ms_way = 9;
    step();
    drain();
    check_array();

    // hot locations with every requester
    hot_ways = 2;
    p_hot = 85;
    set_traffic(60, 20, 40, 20);
    random_rounds(4, 2000, 0, 0);
  endtask

  task automatic test_ecc();
    p_hot = 20;
    p_target = 0;
    for (int round = 0; round < 8; round++) begin
      inject(16, 50);
      // every kind of read of the injected beats
      foreach (inject_keys[i]) begin
        int key = inject_keys[i];
        int set = key / 32;
        int way = (key / 2) % 16;
        case ($urandom_range(
            5
        ))
          0: issue(0, set, way);
          1: if (free_wb() >= 0) issue(1, set, way);
          2: issue(2, set, way, {$urandom, $urandom});
          3:
          if (AMO_EN != 0) issue(3, set, way, '0, 2'b00, $urandom_range(8), 1, (key % 2) * 32 + 8);
          4: begin
            directed_ms = 1;
            directed_ms_set = set;
            directed_ms_way = way;
            step();
          end
          default: issue(2, set, way, '1);
        endcase
        if ($urandom_range(3) == 0) idle($urandom_range(3));
      end
      drain();
      check_array();
      // injected beats under random traffic aimed at them
      inject(12, 40);
      p_target = 40;
      set_traffic(50, 10, 20, 10);
      idle(800);
      drain();
      check_array();
      p_target = 0;
    end
    // a fill landing between the read and the write of a write-back
    for (int delay = 0; delay < 12; delay++) begin
      int set = 24 + delay % 4;
      int way = delay;
      int key = key_of(set, way, 0);
      logic [CODE_W-1:0] raw;
      inject_t record;
      if (gold_poison[key] || injected.exists(key)) continue;
      raw = backdoor_read(key);
      raw[2*39+7] = ~raw[2*39+7];
      record = '{
          double_err: 0,
          syndrome: code_column(7),
          raw: raw,
          touched: 0,
          read_seen: 0,
          reported: 0
      };
      backdoor_write(key, raw);
      injected[key] = record;
      inject_keys.push_back(key);
      issue(0, set, way);
      idle(delay);
      send_fill(set, way, 1, 0);
      drain();
      check_array();
    end

    // a second read before the write-back, and reads of beats never touched
    inject(20, 30);
    foreach (inject_keys[i]) begin
      if (i % 2 == 0) begin
        issue(0, inject_keys[i] / 32, (inject_keys[i] / 2) % 16);
        issue(0, inject_keys[i] / 32, (inject_keys[i] / 2) % 16);
      end
    end
    drain();
    check_array();

    // a corrected and an uncorrectable word in one beat, under every kind of read
    for (int variant = 0; variant < 24; variant++) begin
      int set = 28 + variant % 4;
      int way = variant % 16;
      int beat = variant / 2 % 2;
      int key = key_of(set, way, beat);
      int single_word = variant % 8;
      int double_word = (variant + 1 + variant / 8) % 8;
      logic [CODE_W-1:0] raw;
      inject_t record;
      if (gold_poison[key] || injected.exists(key)) continue;
      raw = backdoor_read(key);
      raw[single_word*39+variant%39] = ~raw[single_word*39+variant%39];
      raw[double_word*39+4] = ~raw[double_word*39+4];
      raw[double_word*39+35] = ~raw[double_word*39+35];
      record = '{
          double_err: 1,
          syndrome: code_column(4) ^ code_column(35),
          raw: raw,
          touched: 0,
          read_seen: 0,
          reported: 0
      };
      backdoor_write(key, raw);
      injected[key] = record;
      inject_keys.push_back(key);
      case (variant % 6)
        0: issue(0, set, way);
        1: issue(1, set, way);
        2: issue(2, set, way, beat ? {32'h00ff_0f00, 32'h0} : {32'h0, 32'h00ff_0f00});
        3: issue(4, set, way);
        4: begin
          directed_ms = 1;
          directed_ms_set = set;
          directed_ms_way = way;
          step();
        end
        default: begin
          if (AMO_EN != 0) issue(3, set, way, '0, 2'b00, 1, 1, beat * 32 + 16);
          else issue(0, set, way);
        end
      endcase
      drain();
      check_array();
    end
  endtask

  // patrol scrub of injected beats, alone and between random traffic
  task automatic test_scrub();
    p_hot = 20;
    p_target = 0;
    for (int round = 0; round < 6; round++) begin
      inject(16, 50);
      foreach (inject_keys[i]) begin
        int key = inject_keys[i];
        issue(4, key / 32, (key / 2) % 16);
        if ($urandom_range(3) == 0) issue(4, $urandom_range(SETS - 1), $urandom_range(15));
        if ($urandom_range(3) == 0) idle($urandom_range(4));
      end
      drain();
      check_array();

      inject(12, 50);
      p_target = 40;
      set_traffic(40, 10, 20, 10);
      foreach (inject_keys[i]) begin
        int key = inject_keys[i];
        issue(4, key / 32, (key / 2) % 16);
        idle($urandom_range(6));
      end
      drain();
      check_array();
      p_target = 0;
    end
  endtask

  task automatic test_poison();
    // poisoned full write, partial writes into it, then a full write that clears it
    issue(2, 13, 0, '1, 2'b11);
    issue(0, 13, 0);
    issue(2, 13, 0, {32'h0000_ffff, 32'hffff_0000});
    issue(0, 13, 0);
    issue(2, 13, 0, {32'hffff_ffff, 32'h7fff_ffff});
    issue(0, 13, 0);
    issue(2, 13, 0, {32'h0, 32'hffff_ffff});
    issue(1, 13, 0);
    drain();
    check_array();
    if (gold_poison[key_of(13, 0, 0)] || gold_poison[key_of(13, 0, 1)])
      fail("full writes did not clear the poison in the model");

    // a poisoned partial write into a clean beat, poisoned fills and snoop data
    issue(2, 14, 1, {32'h0, 32'h0000_00f0}, 2'b01);
    send_fill(15, 2, 1, 1, 0, 1);
    send_snoop(16, 3, 1, 1);
    idle(3);
    issue(0, 14, 1);
    issue(0, 15, 2);
    issue(0, 16, 3);
    drain();
    check_array();

    // uncorrectable beat, then a partial write and a full write
    begin
      int key = key_of(17, 4, 0);
      logic [CODE_W-1:0] raw = backdoor_read(key);
      inject_t record;
      raw[3*39+5] = ~raw[3*39+5];
      raw[3*39+36] = ~raw[3*39+36];
      record = '{
          double_err: 1,
          syndrome: code_column(5) ^ code_column(36),
          raw: raw,
          touched: 0,
          read_seen: 0,
          reported: 0
      };
      backdoor_write(key, raw);
      injected[key] = record;
      inject_keys.push_back(key);
    end
    issue(2, 17, 4, {32'h0, 32'h0000_0f0f});
    issue(0, 17, 4);
    issue(2, 17, 4, {32'h0, 32'hffff_ffff});
    issue(0, 17, 4);
    drain();
    check_array();

    // random traffic with plenty of poison
    p_poison = 30;
    p_hot = 60;
    set_traffic(50, 15, 30, 15);
    random_rounds(3, 2000, 8, 50);
    p_poison = 5;
  endtask

  task automatic test_atomic();
    if (AMO_EN == 0) return;
    for (int round = 0; round < 3; round++) begin
      for (int op = 0; op < 9; op++) begin
        for (int size = 0; size < 2; size++) begin
          for (int n = 0; n < 8; n++) begin
            int set = $urandom_range(SETS - 1);
            int way = $urandom_range(15);
            int offset = size ? $urandom_range(7) * 8 : $urandom_range(15) * 4;
            if (n < 2) begin
              set = 20;
              way = 0;
            end
            issue(3, set, way, '0, 2'b00, op, size[0], offset);
            if ($urandom_range(2) == 0) idle($urandom_range(4));
          end
        end
      end
      drain();
      check_array();
    end

    // corner operands: sign boundaries in both sizes
    for (int op = 5; op < 9; op++) begin
      for (int size = 0; size < 2; size++) begin
        t4_t r;
        issue(2, 21, 1, '1);
        r.valid = 1;
        r.op = 3;
        r.set = 21;
        r.way = 1;
        r.data = {8{64'h8000_0000_8000_0000}};
        r.mask = '0;
        r.poison = 0;
        r.hdr = ++hdr_counter;
        r.wb_idx = 0;
        r.amo_op = op;
        r.amo_size = size[0];
        r.amo_offset = 40;
        while (!t4_permitted_next()) step();
        directed_t4 = r;
        step();
        issue(0, 21, 1);
      end
    end
    drain();
    check_array();

    // atomics on poisoned beats: stored poison and an uncorrectable word
    issue(2, 22, 2, '1, 2'b10);
    issue(3, 22, 2, '0, 2'b00, 1, 1, 40);
    issue(3, 22, 2, '0, 2'b00, 1, 1, 8);
    begin
      int key = key_of(23, 6, 1);
      logic [CODE_W-1:0] raw;
      inject_t record;
      drain();
      raw = backdoor_read(key);
      raw[7*39+1] = ~raw[7*39+1];
      raw[7*39+2] = ~raw[7*39+2];
      record = '{
          double_err: 1,
          syndrome: code_column(1) ^ code_column(2),
          raw: raw,
          touched: 0,
          read_seen: 0,
          reported: 0
      };
      backdoor_write(key, raw);
      injected[key] = record;
      inject_keys.push_back(key);
    end
    issue(3, 23, 6, '0, 2'b00, 3, 0, 60);
    issue(0, 23, 6);
    drain();
    check_array();

    // back-to-back atomics on one word under traffic
    for (int n = 0; n < 40; n++) issue(3, 24, 3, '0, 2'b00, $urandom_range(8), 1, 16);
    w_atomic = 40;
    p_hot = 70;
    set_traffic(70, 10, 20, 10);
    random_rounds(3, 1500, 6, 50);
  endtask

  task automatic test_fullrate();
    int beats_before;
    int start;
    only_sub0 = 1;
    p_hot = 30;
    hot_sets = '{0, 4, 8};
    w_read = 60;
    w_victim = 10;
    w_write = 25;
    w_atomic = AMO_EN != 0 ? 5 : 0;
    set_traffic(100, 0, 0, 0);
    beats_before = lane_beats;
    start = cycle;
    idle(3000);
    $display("full rate to one sub-bank: %0d lane beats in %0d cycles", lane_beats - beats_before,
             cycle - start);
    drain();
    check_array();

    // reads only, to measure the lane
    w_victim = 0;
    w_write  = 0;
    w_atomic = 0;
    set_traffic(100, 0, 0, 0);
    beats_before = lane_beats;
    start = cycle;
    idle(2000);
    if (lane_beats - beats_before < (cycle - start) * 8 / 10)
      fail($sformatf(
           "grant reads to one sub-bank used the lane only %0d of %0d cycles",
           lane_beats - beats_before,
           cycle - start
           ));
    drain();
    check_array();

    // with fills and snoop data into the same sub-bank
    w_read   = 50;
    w_victim = 10;
    w_write  = 30;
    w_atomic = AMO_EN != 0 ? 10 : 0;
    set_traffic(100, 20, 40, 10);
    random_rounds(3, 2000, 6, 30);
    only_sub0 = 0;
  endtask

  task automatic test_random();
    p_hot = 30;
    hot_ways = 4;
    set_traffic(55, 15, 35, 15);
    random_rounds(2, 2000, 0, 0);
    p_target = 15;
    random_rounds(8, 2000, 10, 40);
    p_target = 0;
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_columns();

    errors = 0;
    cycle = 0;
    hdr_counter = 0;
    snoop_credits = 4;
    traffic = 0;
    p_hot = 30;
    p_target = 0;
    p_poison = 5;
    w_read = 40;
    w_victim = 15;
    w_write = 30;
    w_atomic = AMO_EN != 0 ? 15 : 0;
    hot_sets = '{5, 6, 9};
    hot_ways = 2;
    only_sub0 = 0;
    directed_t4.valid = 0;
    running = 0;
    foreach (wb_busy[i]) wb_busy[i] = 0;

    rst_n = 1;
    clear_inputs();
    ms_dreq_valid = 0;
    #1 rst_n = 0;
    repeat (2) @(negedge clk);
    for (int key = 0; key < BEATS; key++) begin
      gold_data[key]   = random_beat();
      gold_poison[key] = $urandom_range(49) == 0;
      gold_words[key]  = {8{gold_poison[key]}};
      backdoor_write(key, encode_beat(gold_data[key], gold_words[key]));
    end
    repeat (5) @(negedge clk);
    rst_n   = 1;
    running = 1;
    #2;

    case (test)
      "random": test_random();
      "order": test_order();
      "ecc": test_ecc();
      "poison": test_poison();
      "scrub": test_scrub();
      "atomic": test_atomic();
      "fullrate": test_fullrate();
      default: fail($sformatf("unknown test %s", test));
    endcase
    drain();
    check_array();

    $display("%0d cycles, %0d grants, %0d victim beats, %0d error reports", cycle, grants_seen,
             wb_seen, errs_seen);
    if (errors == 0) $display("PASS %s", test);
    else $display("FAIL %s with %0d errors", test, errors);
    $finish;
  end

endmodule
