module credit_case #(
    parameter int MAX    = 4,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic rst_n;
  logic take;
  logic give;
  logic avail;
  logic [$clog2(MAX+1)-1:0] count;

  yl2_credit #(
      .MAX(MAX)
  ) u_credit (
      .clk  (clk),
      .rst_n(rst_n),
      .take (take),
      .give (give),
      .avail(avail),
      .count(count)
  );

  int model;
  int take_bias;
  int give_bias;
  int empty_cycles;
  int both_cycles;

  task automatic fail(string what);
    errors++;
    if (errors <= 10)
      $display(
          "credit MAX=%0d %s at %0t: model %0d count %0d avail %b",
          MAX,
          what,
          $time,
          model,
          count,
          avail
      );
  endtask

  initial begin
    done = 0;
    errors = 0;
    empty_cycles = 0;
    both_cycles = 0;
    rst_n = 0;
    take = 0;
    give = 0;
    model = MAX;
    repeat (3) @(negedge clk);
    rst_n = 1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 300 == 0) begin
        take_bias = $urandom_range(10, 90);
        give_bias = $urandom_range(10, 90);
      end

      if (int'(count) != model) fail("count");
      if (avail !== (model != 0)) fail("avail");
      if (model == 0) empty_cycles++;

      // a credit is taken only when one is there and given back only when one is out
      take = (model > 0) && ($urandom_range(99) < take_bias);
      give = ($urandom_range(99) < give_bias) && (model < MAX || take);
      if (take && give) both_cycles++;

      if (cycle % 7001 == 7000) begin
        rst_n = 0;
        model = MAX;
        @(negedge clk);
        rst_n = 1;
        continue;
      end

      @(posedge clk);
      model = model - int'(take) + int'(give);
      @(negedge clk);
    end

    if (empty_cycles == 0 || both_cycles == 0) fail("corner never reached");
    $display("credit MAX=%0d: %0d empty cycles, %0d take and give cycles, %0d errors", MAX,
             empty_cycles, both_cycles, errors);
    done = 1;
  end

endmodule

module tb_credit;

  logic clk = 0;
  always #5 clk = ~clk;

  logic [3:0] done;
  int errors[4];

  credit_case #(
      .MAX(1)
  ) u_max1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  credit_case #(
      .MAX(4)
  ) u_max4 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  credit_case #(
      .MAX(5)
  ) u_max5 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  credit_case #(
      .MAX(16)
  ) u_max16 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
