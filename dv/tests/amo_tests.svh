  localparam int AMO_ROUNDS = 24;
  localparam int AMO_STORE_CORES = 7;

  // grants on the watched line, whole lines after the last beat
  logic [41:0] amo_line = '1;
  logic [63:0] amo_old[CORES][$];
  logic [511:0] amo_read_data;
  int amo_reads = 0;
  bit amo_beat[CORES];
  logic [255:0] amo_beat0[CORES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int core = 0; core < CORES; core++) amo_beat[core] = 1'b0;
    end else begin
      for (int core = 0; core < CORES; core++)
        if (core_gnt_valid[core] && core_gnt_ready[core]) begin
          if (amo_beat[core]) begin
            logic [511:0] data;
            data = {core_gnt_data[core*256+:256], amo_beat0[core]};
            amo_beat[core] = 1'b0;
            if (core_gnt_line[core*42+:42] == amo_line) begin
              if (core_gnt_opcode[core*4+:4] == OPC_ATOMIC) amo_old[core].push_back(data[63:0]);
              if (core_gnt_opcode[core*4+:4] == OPC_READ_UNCACHED) begin
                amo_read_data = data;
                amo_reads++;
              end
            end
          end else if (core_gnt_has_data[core] && !core_gnt_last[core]) begin
            amo_beat0[core] = core_gnt_data[core*256+:256];
            amo_beat[core]  = 1'b1;
          end
        end
    end
  end

  class amo_tests;

    static function logic [63:0] add_operand(input int core, input int round);
      return 64'(core) * 64'd256 + 64'(round) + 64'd1;
    endfunction

    // Eight cores add to word 0 of one line while cores 0 to 6 store to words 1 to 7 of it, and
    // every core runs the other operations on a second line.
    static task test_amo_contention();
      logic [47:0] counter;
      logic [47:0] mixed;
      logic [63:0] operand_of[logic [63:0]];
      logic [63:0] value;
      int total;

      counter = fresh_address(0);
      mixed = fresh_address(0);
      amo_line = counter[47:6];
      for (int core = 0; core < CORES; core++) begin
        amo_old[core].delete();
        snoop_ready_pct[core] = 70;
        grant_ready_pct[core] = 60;
        ack_delay_max[core] = 4;
      end
      for (int bank = 0; bank < BANKS; bank++) memory_knobs(bank, 20 + 5 * bank, 70, 1'b1, 1'b0);

      /*verilator unroll_disable*/
      for (int round = 0; round < AMO_ROUNDS; round++) begin
        /*verilator unroll_disable*/
        for (int core = 0; core < CORES; core++) begin
          logic [47:0] target;
          int op;
          bit size64;
          push_atomic(core, counter, AMO_ADD, 1'b1, add_operand(core, round));
          op = (core + round) % 9;
          size64 = 1'((core + round / 3) % 2);
          target = {mixed[47:6], 3'((core + round) % 8), 3'd0};
          if (!size64) target[2] = 1'(round % 2);
          push_atomic(core, target, op, size64, {$urandom, $urandom});
          if (core < AMO_STORE_CORES) push(core, CMD_STORE, {counter[47:6], 3'(core + 1), 3'd0});
        end
      end
      wait_idle(64);

      push(0, CMD_READ_UNCACHED, counter);
      wait_idle(32);
      if (AMO_EN == 0) return;
      if (amo_reads != 1) begin
        yl2_ref_fail(0, longint'(counter), $sformatf(
                     "%0d ReadUncached grants of the counter line, expected 1", amo_reads));
        return;
      end

      // the old values must chain from the initial value, one add after another
      total = 0;
      for (int core = 0; core < CORES; core++) begin
        if (amo_old[core].size() != AMO_ROUNDS)
          yl2_ref_fail(core, longint'(counter), $sformatf(
                       "%0d Atomic grants, expected %0d", amo_old[core].size(), AMO_ROUNDS));
        for (int round = 0; round < amo_old[core].size(); round++) begin
          if (operand_of.exists(amo_old[core][round]))
            yl2_ref_fail(core, longint'(counter), $sformatf(
                         "two adds returned the old value %h", amo_old[core][round]));
          operand_of[amo_old[core][round]] = add_operand(core, round);
          total++;
        end
      end
      value = {16'hC0DE, counter};
      for (int step = 0; step < total; step++) begin
        if (!operand_of.exists(value)) begin
          yl2_ref_fail(-1, longint'(counter), $sformatf(
                       "no add returned %h after %0d of %0d adds, so the old values fit no order",
                       value, step, total));
          break;
        end
        value += operand_of[value];
      end
      if (amo_read_data[63:0] != value)
        yl2_ref_fail(-1, longint'(counter), $sformatf(
                     "counter is %h after the adds, expected %h", amo_read_data[63:0], value));

      // each neighbour holds the last store of its core
      for (int core = 0; core < AMO_STORE_CORES; core++) begin
        logic [63:0] expected;
        expected = {4'hA, 4'(core), 56'(AMO_ROUNDS)};
        if (amo_read_data[64*(core+1)+:64] != expected)
          yl2_ref_fail(core, longint'({counter[47:6], 3'(core + 1), 3'd0}), $sformatf(
                       "neighbour word is %h, expected the last store %h",
                       amo_read_data[64*(core+1)+:64], expected));
      end
    endtask

  endclass

  `TB_TEST(amo_contention, amo_tests::test_amo_contention())
