  int tag_word_bits;
  int state_word_bits;

  class tb_backdoor;

    static function int secded_bits(input int data_bits);
      int check;
      check = 0;
      while ((1 << check) < data_bits + check + 1) check++;
      return data_bits + check + 1;
    endfunction

    static function logic [2047:0] tag_row(input int bank, input int set);
      case (bank)
        0: return 2048'(u_top.gen_bank[0].u_bank.u_dir.u_tag_ram.mem[set]);
        1: return 2048'(u_top.gen_bank[1].u_bank.u_dir.u_tag_ram.mem[set]);
        2: return 2048'(u_top.gen_bank[2].u_bank.u_dir.u_tag_ram.mem[set]);
        default: return 2048'(u_top.gen_bank[3].u_bank.u_dir.u_tag_ram.mem[set]);
      endcase
    endfunction

    static function logic [2047:0] state_row(input int bank, input int set);
      case (bank)
        0: return 2048'(u_top.gen_bank[0].u_bank.u_dir.u_state_ram.mem[set]);
        1: return 2048'(u_top.gen_bank[1].u_bank.u_dir.u_state_ram.mem[set]);
        2: return 2048'(u_top.gen_bank[2].u_bank.u_dir.u_state_ram.mem[set]);
        default: return 2048'(u_top.gen_bank[3].u_bank.u_dir.u_state_ram.mem[set]);
      endcase
    endfunction

    `define TB_DATA_ROW(b, k) \
        (b * 4 + k): return 512'(u_top.gen_bank[b].u_bank.u_data.gen_sub[k].u_ram.mem[row]);

    static function logic [511:0] data_row(input int bank, input int sub, input int row);
      case (bank * 4 + sub)
        `TB_DATA_ROW(0, 0)
        `TB_DATA_ROW(0, 1)
        `TB_DATA_ROW(0, 2)
        `TB_DATA_ROW(0, 3)
        `TB_DATA_ROW(1, 0)
        `TB_DATA_ROW(1, 1)
        `TB_DATA_ROW(1, 2)
        `TB_DATA_ROW(1, 3)
        `TB_DATA_ROW(2, 0)
        `TB_DATA_ROW(2, 1)
        `TB_DATA_ROW(2, 2)
        `TB_DATA_ROW(2, 3)
        `TB_DATA_ROW(3, 0)
        `TB_DATA_ROW(3, 1)
        `TB_DATA_ROW(3, 2)
        default: return 512'(u_top.gen_bank[3].u_bank.u_data.gen_sub[3].u_ram.mem[row]);
      endcase
    endfunction

    `undef TB_DATA_ROW

    static function void backdoor_setup();
      int tag_row_bits;
      int state_row_bits;
      int data_row_bits;
      tag_row_bits = $bits(u_top.gen_bank[0].u_bank.u_dir.u_tag_ram.mem[0]);
      state_row_bits = $bits(u_top.gen_bank[0].u_bank.u_dir.u_state_ram.mem[0]);
      data_row_bits = $bits(u_top.gen_bank[0].u_bank.u_data.gen_sub[0].u_ram.mem[0]);
      tag_word_bits = tag_row_bits / 16;
      state_word_bits = state_row_bits / 16;
      if (tag_word_bits != secded_bits(TAG_BITS + 1) || state_word_bits != secded_bits(DIR_BITS) ||
          data_row_bits != 8 * secded_bits(32))
        $display("WARNING back door rows are %0d, %0d and %0d bits, expected %0d, %0d and %0d",
                 tag_row_bits, state_row_bits, data_row_bits, 16 * secded_bits(TAG_BITS + 1),
                 16 * secded_bits(DIR_BITS), 8 * secded_bits(32));
    endfunction

    // way and directory word of a line present in the L2, check bits ignored
    static function bit dir_lookup(input logic [41:0] line, output int way,
                                      output logic [DIR_BITS-1:0] dir);
      int bank;
      int set;
      logic [39:0] tag;
      logic [2047:0] tags;
      logic [2047:0] states;
      bank = int'(line[1:0]);
      set = int'((line >> 2) & 42'(SETS - 1));
      tag = 40'(line >> (2 + SET_BITS));
      tags = tag_row(bank, set);
      states = state_row(bank, set);
      way = -1;
      dir = '0;
      for (int w = 0; w < 16; w++) begin
        logic [63:0] word;
        word = 64'(tags >> (w * tag_word_bits));
        if (word[TAG_BITS] && word[TAG_BITS-1:0] == tag[TAG_BITS-1:0]) begin
          if (way >= 0)
            yl2_ref_fail(-1, longint'({line, 6'd0}), $sformatf(
                         "line present in ways %0d and %0d", way, w));
          way = w;
          dir = DIR_BITS'(states >> (w * state_word_bits));
        end
      end
      return way >= 0;
    endfunction

    // every way of one set, check bits ignored
    static function void set_entries(input int bank, input int set, output logic [41:0] lines[16],
                                     output logic [DIR_BITS-1:0] dirs[16], output logic [15:0] valid);
      logic [2047:0] tags;
      logic [2047:0] states;
      tags = tag_row(bank, set);
      states = state_row(bank, set);
      for (int w = 0; w < 16; w++) begin
        logic [63:0] word;
        word = 64'(tags >> (w * tag_word_bits));
        valid[w] = word[TAG_BITS];
        lines[w] = make_line(bank, set, longint'(word[TAG_BITS-1:0]), SET_BITS);
        dirs[w] = DIR_BITS'(states >> (w * state_word_bits));
      end
    endfunction

    // the line's data words from the array, check bits dropped
    static function logic [511:0] data_line(input logic [41:0] line, input int way);
      int bank;
      int set;
      logic [511:0] value;
      bank = int'(line[1:0]);
      set = int'((line >> 2) & 42'(SETS - 1));
      for (int beat = 0; beat < 2; beat++) begin
        logic [511:0] row;
        row = data_row(bank, set & 3, ((set >> 2) << 5) | (way << 1) | beat);
        for (int word = 0; word < 8; word++) value[256*beat+32*word+:32] = row[39*word+:32];
      end
      return value;
    endfunction

  endclass

  function automatic logic [2047:0] tag_row(input int bank, input int set);
    return tb_backdoor::tag_row(bank, set);
  endfunction

  function automatic logic [2047:0] state_row(input int bank, input int set);
    return tb_backdoor::state_row(bank, set);
  endfunction

  function automatic logic [511:0] data_row(input int bank, input int sub, input int row);
    return tb_backdoor::data_row(bank, sub, row);
  endfunction

  function automatic void backdoor_setup();
    tb_backdoor::backdoor_setup();
  endfunction

  function automatic bit dir_lookup(input logic [41:0] line, output int way,
                                    output logic [DIR_BITS-1:0] dir);
    return tb_backdoor::dir_lookup(line, way, dir);
  endfunction

  function automatic logic [511:0] data_line(input logic [41:0] line, input int way);
    return tb_backdoor::data_line(line, way);
  endfunction
