module secded_case #(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = 7,
    parameter int WORDS   = 200,
    parameter int DOUBLES = 4000
) (
    output logic done,
    output int   errors
);

  localparam int CODE_W = DATA_W + CHECK_W;
  localparam logic [CHECK_W-1:0] ALL_ONES = '1;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] stored;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] poisoned;
  logic [DATA_W-1:0] data_out;
  logic [CHECK_W-1:0] syndrome;
  logic err_single;
  logic err_double;
  logic poison;

  yl2_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data_in (data),
      .code_out(code)
  );

  yl2_secded_poison #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_poison (
      .data_in (data),
      .code_out(poisoned)
  );

  yl2_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .code_in   (stored),
      .data_out  (data_out),
      .syndrome  (syndrome),
      .err_single(err_single),
      .err_double(err_double),
      .poison    (poison)
  );

  function automatic logic [DATA_W-1:0] random_data();
    logic [(DATA_W+31)/32*32-1:0] value;
    for (int i = 0; i < DATA_W; i += 32) value[i+:32] = $urandom();
    return value[DATA_W-1:0];
  endfunction

  task automatic fail(string what, int position_a, int position_b);
    errors++;
    if (errors <= 10)
      $display(
          "secded (%0d,%0d) %s: data %h flips %0d %0d -> out %h syn %b s%0b d%0b p%0b",
          CODE_W,
          DATA_W,
          what,
          data,
          position_a,
          position_b,
          data_out,
          syndrome,
          err_single,
          err_double,
          poison
      );
  endtask

  int double_as_poison;
  int poison_flip_as_single;
  int position_a;
  int position_b;

  initial begin
    done = 0;
    errors = 0;
    double_as_poison = 0;
    poison_flip_as_single = 0;
    #1;

    for (int word = 0; word < WORDS; word++) begin
      data = (word == 0) ? '0 : (word == 1) ? '1 : random_data();
      #1;

      // systematic layout and poison pattern
      if (code[DATA_W-1:0] !== data) fail("data field changed", -1, -1);
      if (poisoned !== {~code[CODE_W-1:DATA_W], data}) fail("poison word", -1, -1);

      // clean word
      stored = code;
      #1;
      if (syndrome !== '0 || err_single || err_double || poison || data_out !== data)
        fail("clean", -1, -1);

      // every single flip is corrected and never looks like poison
      for (int position = 0; position < CODE_W; position++) begin
        stored = code ^ (CODE_W'(1) << position);
        #1;
        if (!err_single || err_double || poison || data_out !== data) fail("single", position, -1);
        if (syndrome == ALL_ONES) fail("single gives poison syndrome", position, -1);
      end

      // poison pattern
      stored = poisoned;
      #1;
      if (!poison || err_single || err_double || data_out !== data) fail("poison", -1, -1);

      // poison with one more flip must never decode as clean or as poison
      for (int position = 0; position < CODE_W; position++) begin
        stored = poisoned ^ (CODE_W'(1) << position);
        #1;
        if (!(err_single || err_double) || poison) fail("poison plus flip", position, -1);
        if (err_single) begin
          poison_flip_as_single++;
          if (CHECK_W % 2 == 1) fail("poison plus flip corrected", position, -1);
        end
      end
    end

    // random double flips are flagged and never corrected
    for (int trial = 0; trial < DOUBLES; trial++) begin
      data = random_data();
      position_a = $urandom_range(CODE_W - 1);
      do position_b = $urandom_range(CODE_W - 1); while (position_b == position_a);
      #1;
      stored = code ^ (CODE_W'(1) << position_a) ^ (CODE_W'(1) << position_b);
      #1;
      if (err_single) fail("double corrected", position_a, position_b);
      if (!(err_double || poison)) fail("double missed", position_a, position_b);
      if (poison) begin
        double_as_poison++;
        // with an odd check width the all-ones syndrome has odd weight
        if (CHECK_W % 2 == 1) fail("double gives poison", position_a, position_b);
      end
    end

    $display(
        "secded (%0d,%0d): %0d words, %0d doubles, %0d doubles read as poison, %0d poison flips read as single, %0d errors",
        CODE_W, DATA_W, WORDS, DOUBLES, double_as_poison, poison_flip_as_single, errors);
    done = 1;
  end

endmodule

module tb_secded;

  logic done_39;
  logic done_41;
  logic done_21;
  logic done_63;
  logic done_65;
  int   errors_39;
  int   errors_41;
  int   errors_21;
  int   errors_63;
  int   errors_65;

  secded_case #(
      .DATA_W (32),
      .CHECK_W(7),
      .WORDS  (400),
      .DOUBLES(5000)
  ) u_39 (
      .done  (done_39),
      .errors(errors_39)
  );

  secded_case #(
      .DATA_W (34),
      .CHECK_W(7),
      .WORDS  (400),
      .DOUBLES(5000)
  ) u_41 (
      .done  (done_41),
      .errors(errors_41)
  );

  secded_case #(
      .DATA_W (15),
      .CHECK_W(6),
      .WORDS  (400),
      .DOUBLES(5000)
  ) u_21 (
      .done  (done_21),
      .errors(errors_21)
  );

  secded_case #(
      .DATA_W (56),
      .CHECK_W(7),
      .WORDS  (100),
      .DOUBLES(2000)
  ) u_63 (
      .done  (done_63),
      .errors(errors_63)
  );

  secded_case #(
      .DATA_W (57),
      .CHECK_W(8),
      .WORDS  (100),
      .DOUBLES(2000)
  ) u_65 (
      .done  (done_65),
      .errors(errors_65)
  );

  initial begin
    wait (done_39 && done_41 && done_21 && done_63 && done_65);
    if (errors_39 + errors_41 + errors_21 + errors_63 + errors_65 == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
