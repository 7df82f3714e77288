module arb_case #(
    parameter int N      = 4,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;

  logic rst_n;
  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] grant;
  logic grant_valid;
  logic [IDX_W-1:0] grant_idx;

  yl2_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_idx  (grant_idx)
  );

  int pointer;
  int expected;
  int waits[N];
  int worst_wait;
  int grants;

  task automatic fail(string what);
    errors++;
    if (errors <= 10)
      $display(
          "arb N=%0d %s at %0t: req %b grant %b idx %0d expected %0d",
          N,
          what,
          $time,
          req,
          grant,
          grant_idx,
          expected
      );
  endtask

  initial begin
    done = 0;
    errors = 0;
    worst_wait = 0;
    grants = 0;
    pointer = 0;
    foreach (waits[i]) waits[i] = 0;
    rst_n = 0;
    req = '0;
    advance = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // requesters hold until served, with rare withdrawals and new arrivals
      for (int i = 0; i < N; i++) begin
        if (!req[i] && $urandom_range(99) < 40) req[i] = 1;
        else if (req[i] && $urandom_range(99) < 2) req[i] = 0;
      end
      advance = ($urandom_range(99) < 70);
      #1;

      // first requester at or after the pointer
      expected = -1;
      for (int step = 0; step < N; step++) begin
        if (expected < 0 && req[(pointer+step)%N]) expected = (pointer + step) % N;
      end

      if (grant_valid !== (expected >= 0)) fail("grant_valid");
      if (expected >= 0) begin
        if (grant !== N'(1) << expected) fail("grant");
        if (int'(grant_idx) != expected) fail("grant_idx");
      end else if (grant !== '0) fail("grant without request");

      @(posedge clk);
      if (advance && expected >= 0) begin
        grants++;
        for (int i = 0; i < N; i++) begin
          if (i == expected) waits[i] = 0;
          else if (req[i]) begin
            waits[i]++;
            if (waits[i] > worst_wait) worst_wait = waits[i];
            if (waits[i] > N - 1) fail("requester starved");
          end
        end
        pointer = (expected + 1) % N;
      end

      // the served requester drops its request
      @(negedge clk);
      if (advance && expected >= 0) req[expected] = 0;
      for (int i = 0; i < N; i++) if (!req[i]) waits[i] = 0;
    end

    if (N > 1 && worst_wait != N - 1) fail("worst wait never reached");
    $display("arb N=%0d: %0d grants, worst wait %0d, %0d errors", N, grants, worst_wait, errors);
    done = 1;
  end

endmodule

module tb_rr_arb;

  logic clk = 0;
  always #5 clk = ~clk;

  logic [4:0] done;
  int errors[5];

  arb_case #(
      .N(1)
  ) u_n1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  arb_case #(
      .N(2)
  ) u_n2 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  arb_case #(
      .N(3)
  ) u_n3 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  arb_case #(
      .N(8)
  ) u_n8 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  arb_case #(
      .N(9)
  ) u_n9 (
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
