module tb_rst_sync;

  logic clk = 0;
  always #5 clk = ~clk;

  logic rst_n_in;
  logic rst_n_out;
  int   errors = 0;
  int   edges;

  yl2_rst_sync u_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  task automatic check(logic expected, string what);
    if (rst_n_out !== expected) begin
      errors++;
      $display("rst_sync %s at %0t: rst_n_out %b", what, $time, rst_n_out);
    end
  endtask

  initial begin
    rst_n_in = 0;
    repeat (3) @(posedge clk);
    #1 check(0, "held in reset");

    for (int trial = 0; trial < 20; trial++) begin
      // release away from the edge, then count edges until the output follows
      #($urandom_range(1, 8));
      rst_n_in = 1;
      #0 check(0, "released at once");
      @(posedge clk);
      #1 check(0, "released after one edge");
      @(posedge clk);
      #1 check(1, "not released after two edges");
      repeat ($urandom_range(0, 5)) @(posedge clk);

      // assertion reaches the output without a clock
      #($urandom_range(1, 8));
      rst_n_in = 0;
      #1 check(0, "assertion waited for a clock");
      repeat ($urandom_range(1, 3)) @(posedge clk);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
