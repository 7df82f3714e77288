module fifo_case #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 4,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [$clog2(DEPTH+1)-1:0] count;

  yl2_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  logic [WIDTH-1:0] model[$];
  int push_bias;
  int pop_bias;
  int pushes;
  int full_cycles;
  bit push;
  bit pop;

  task automatic fail(string what);
    errors++;
    if (errors <= 10)
      $display(
          "fifo %0dx%0d %s at %0t: model size %0d count %0d valid %b ready %b data %h",
          WIDTH,
          DEPTH,
          what,
          $time,
          model.size(),
          count,
          out_valid,
          in_ready,
          out_data
      );
  endtask

  initial begin
    done = 0;
    errors = 0;
    pushes = 0;
    full_cycles = 0;
    rst_n = 0;
    in_valid = 0;
    out_ready = 0;
    in_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // change the traffic mix now and then
      if (cycle % 500 == 0) begin
        push_bias = $urandom_range(10, 90);
        pop_bias  = $urandom_range(10, 90);
      end

      // outputs against the queue model
      if (int'(count) != model.size()) fail("count");
      if (in_ready !== (model.size() < DEPTH)) fail("in_ready");
      if (out_valid !== (model.size() > 0)) fail("out_valid");
      if (model.size() > 0 && out_data !== model[0]) fail("out_data");
      if (model.size() == DEPTH) full_cycles++;

      // stimulus
      in_valid = ($urandom_range(99) < push_bias);
      in_data = WIDTH'($urandom());
      out_ready = ($urandom_range(99) < pop_bias);
      push = in_valid && model.size() < DEPTH;
      pop = out_ready && model.size() > 0;

      // occasional reset in the middle of traffic
      if (cycle % 4999 == 4998) begin
        rst_n = 0;
        model.delete();
        @(negedge clk);
        rst_n = 1;
        continue;
      end

      @(posedge clk);
      if (pop) void'(model.pop_front());
      if (push) begin
        model.push_back(in_data);
        pushes++;
      end
      @(negedge clk);
    end

    if (full_cycles == 0) fail("never filled");
    $display("fifo %0dx%0d: %0d pushes, %0d full cycles, %0d errors", WIDTH, DEPTH, pushes,
             full_cycles, errors);
    done = 1;
  end

endmodule

module tb_fifo;

  logic clk = 0;
  always #5 clk = ~clk;

  logic [4:0] done;
  int errors[5];

  fifo_case #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_depth1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  fifo_case #(
      .WIDTH(13),
      .DEPTH(2)
  ) u_depth2 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  fifo_case #(
      .WIDTH(8),
      .DEPTH(3)
  ) u_depth3 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  fifo_case #(
      .WIDTH(32),
      .DEPTH(4)
  ) u_depth4 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  fifo_case #(
      .WIDTH(1),
      .DEPTH(5)
  ) u_depth5 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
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
