module ram_sp_case #(
    parameter int WIDTH  = 16,
    parameter int DEPTH  = 64,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);
`ifdef YL2_SYNTH
  localparam bit BACKDOOR = (WIDTH * DEPTH <= 4096);
`else
  localparam bit BACKDOOR = 1;
`endif

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  yl2_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .rst_n(1'b1),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] pattern;
  bit expected_valid;
  bit read_now;
  int window;
  int reads;
  int checks;

  function automatic logic [WIDTH-1:0] random_word();
    logic [(WIDTH+31)/32*32-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) value[i+:32] = $urandom();
    return value[WIDTH-1:0];
  endfunction

  // a narrow window now and then, so reads meet recent writes and tile edges
  function automatic logic [ADDR_W-1:0] random_address();
    if (window >= 0) return ADDR_W'((window + $urandom_range(3)) % DEPTH);
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 10)
      $display(
          "ram_sp %0dx%0d %s at %0t: addr %0d rdata %h expected %h",
          WIDTH,
          DEPTH,
          what,
          $time,
          addr,
          rdata,
          expected
      );
  endtask

  initial begin
    done = 0;
    errors = 0;
    reads = 0;
    checks = 0;
    expected_valid = 0;
    window = -1;
    en = 0;
    we = 0;
    addr = '0;
    wdata = '0;

    // fill through the port so the model starts defined
    for (int row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      en = 1;
      we = 1;
      addr = ADDR_W'(row);
      wdata = random_word();
      model[row] = wdata;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expected_valid) begin
        checks++;
        if (rdata !== expected) fail("read data");
      end

      if (cycle % 200 == 0) begin
        case ($urandom_range(
            3
        ))
          0: window = -1;
          1: window = $urandom_range(DEPTH - 1);
          2: window = (DEPTH > 2048) ? 2046 : DEPTH - 2;
          default: window = 0;
        endcase
      end

      en = ($urandom_range(99) < 60);
      we = 1'($urandom_range(1));
      addr = random_address();
      wdata = random_word();
      read_now = en && !we;

      @(posedge clk);
      if (read_now) begin
        expected = model[addr];
        expected_valid = 1;
        reads++;
      end
      if (en && we) model[addr] = wdata;
    end

    // back door into the array
    if (BACKDOOR) begin
      @(negedge clk);
      en = 0;
      for (int trial = 0; trial < 200; trial++) begin
        addr = ADDR_W'($urandom_range(DEPTH - 1));
        if (u_ram.mem[addr] !== model[addr]) fail("back door read");
        pattern = random_word();
        u_ram.mem[addr] = model[addr] ^ pattern;
        model[addr] = model[addr] ^ pattern;
        en = 1;
        we = 0;
        @(negedge clk);
        en = 0;
        expected = model[addr];
        @(negedge clk);
        if (rdata !== expected) fail("back door write");
      end
    end

    $display("ram_sp %0dx%0d: %0d reads, %0d checks, back door %0d, %0d errors", WIDTH, DEPTH,
             reads, checks, BACKDOOR, errors);
    done = 1;
  end

endmodule

module ram_1r1w_case #(
    parameter int WIDTH  = 16,
    parameter int DEPTH  = 32,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);
`ifdef YL2_SYNTH
  localparam bit BACKDOOR = (WIDTH * DEPTH <= 4096);
`else
  localparam bit BACKDOOR = 1;
`endif

  logic ren;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic wen;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] wmask;

  yl2_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .rst_n(1'b1),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata),
      .wmask(wmask)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] pattern;
  bit expected_valid;
  int window;
  int reads;
  int checks;
  int collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [(WIDTH+31)/32*32-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) value[i+:32] = $urandom();
    return value[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    if (window >= 0) return ADDR_W'((window + $urandom_range(3)) % DEPTH);
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 10)
      $display(
          "ram_1r1w %0dx%0d %s at %0t: raddr %0d rdata %h expected %h",
          WIDTH,
          DEPTH,
          what,
          $time,
          raddr,
          rdata,
          expected
      );
  endtask

  initial begin
    done = 0;
    errors = 0;
    reads = 0;
    checks = 0;
    collisions = 0;
    expected_valid = 0;
    window = -1;
    ren = 0;
    wen = 0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    wmask = '0;

    for (int row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      wen = 1;
      waddr = ADDR_W'(row);
      wdata = random_word();
      wmask = '1;
      model[row] = wdata;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expected_valid) begin
        checks++;
        if (rdata !== expected) fail("read data");
      end

      if (cycle % 200 == 0) begin
        case ($urandom_range(
            3
        ))
          0: window = -1;
          1: window = $urandom_range(DEPTH - 1);
          2: window = (DEPTH > 128) ? 126 : DEPTH - 2;
          default: window = 0;
        endcase
      end

      ren   = ($urandom_range(99) < 60);
      wen   = ($urandom_range(99) < 60);
      raddr = random_address();
      waddr = ($urandom_range(99) < 30) ? raddr : random_address();
      wdata = random_word();
      case ($urandom_range(
          3
      ))
        0: wmask = '1;
        1: wmask = '0;
        default: wmask = random_word();
      endcase

      // read-during-write returns new data under the mask and old data elsewhere
      @(posedge clk);
      if (ren) begin
        expected = model[raddr];
        if (wen && waddr == raddr) begin
          expected = (expected & ~wmask) | (wdata & wmask);
          collisions++;
        end
        expected_valid = 1;
        reads++;
      end
      if (wen) model[waddr] = (model[waddr] & ~wmask) | (wdata & wmask);
    end

    if (BACKDOOR) begin
      @(negedge clk);
      ren = 0;
      wen = 0;
      for (int trial = 0; trial < 200; trial++) begin
        raddr = ADDR_W'($urandom_range(DEPTH - 1));
        if (u_ram.mem[raddr] !== model[raddr]) fail("back door read");
        pattern = random_word();
        u_ram.mem[raddr] = model[raddr] ^ pattern;
        model[raddr] = model[raddr] ^ pattern;
        ren = 1;
        @(negedge clk);
        ren = 0;
        expected = model[raddr];
        @(negedge clk);
        if (rdata !== expected) fail("back door write");
      end
    end

    if (collisions == 0) fail("no read-during-write");
    $display(
        "ram_1r1w %0dx%0d: %0d reads, %0d checks, %0d read-during-write, back door %0d, %0d errors",
        WIDTH, DEPTH, reads, checks, collisions, BACKDOOR, errors);
    done = 1;
  end

endmodule

module tb_ram;

  logic clk = 0;
  always #5 clk = ~clk;

  logic [10:0] done;
  int errors[11];

  // flop arrays
  ram_sp_case #(
      .WIDTH(16),
      .DEPTH(64)
  ) u_sp_16x64 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_sp_case #(
      .WIDTH(8),
      .DEPTH(5)
  ) u_sp_8x5 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  ram_1r1w_case #(
      .WIDTH(16),
      .DEPTH(32)
  ) u_rw_16x32 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  ram_1r1w_case #(
      .WIDTH(12),
      .DEPTH(6)
  ) u_rw_12x6 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // behavioural arrays, or macro tiles under YL2_SYNTH
  ram_sp_case #(
      .WIDTH(39),
      .DEPTH(2048)
  ) u_sp_39x2048 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  ram_sp_case #(
      .WIDTH(50),
      .DEPTH(300)
  ) u_sp_50x300 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  ram_sp_case #(
      .WIDTH(39),
      .DEPTH(5000)
  ) u_sp_39x5000 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  ram_sp_case #(
      .WIDTH(80),
      .DEPTH(4096)
  ) u_sp_80x4096 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  ram_1r1w_case #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_rw_64x128 (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  ram_1r1w_case #(
      .WIDTH(100),
      .DEPTH(300)
  ) u_rw_100x300 (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9])
  );

  ram_1r1w_case #(
      .WIDTH(39),
      .DEPTH(512)
  ) u_rw_39x512 (
      .clk   (clk),
      .done  (done[10]),
      .errors(errors[10])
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
