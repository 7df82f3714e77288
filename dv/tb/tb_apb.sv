module tb_apb (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  int timeout_cycles = 2000;

  // result of the last access
  logic [31:0] last_rdata;
  bit last_error;
  bit last_timeout;
  int last_wait;
  longint last_done_cycle;

  // statistics and protocol faults seen
  longint accesses = 0;
  int faults = 0;
  bit owned = 1'b0;
  longint clock_count = 0;

  // bus state, driven by the access task only
  logic sel = 1'b0;
  logic enable = 1'b0;
  logic write_q = 1'b0;
  logic [11:0] addr_q = '0;
  logic [31:0] wdata_q = '0;
  logic [3:0] strb_q = '0;
  logic [2:0] prot_q = '0;

  assign psel = sel;
  assign penable = enable;
  assign pwrite = write_q;
  assign paddr = addr_q;
  assign pwdata = wdata_q;
  assign pstrb = strb_q;
  assign pprot = prot_q;

  always @(posedge clk) clock_count++;

  // one access: setup, then access cycles until pready. Inputs are sampled on the
  // falling edge, which sees exactly the values the next rising edge takes.
  task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                        input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                        output bit error);
    while (owned) @(posedge clk);
    owned = 1'b1;
    @(posedge clk);
    sel <= 1'b1;
    enable <= 1'b0;
    write_q <= write;
    addr_q <= addr;
    wdata_q <= write ? data : 32'h0;
    strb_q <= write ? strb : 4'h0;
    prot_q <= prot;
    @(posedge clk);
    enable <= 1'b1;
    last_wait = 0;
    last_timeout = 1'b0;
    forever begin
      @(negedge clk);
      if (pready) break;
      last_wait++;
      if (last_wait >= timeout_cycles) begin
        last_timeout = 1'b1;
        break;
      end
    end
    last_rdata = prdata;
    last_error = pslverr;
    @(posedge clk);
    last_done_cycle = clock_count;
    sel <= 1'b0;
    enable <= 1'b0;
    write_q <= 1'b0;
    accesses++;
    owned = 1'b0;
    rdata = last_rdata;
    error = last_error;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] rdata, output bit error);
    access(1'b0, addr, 32'h0, 4'h0, 3'b000, rdata, error);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output bit error);
    logic [31:0] unused;
    access(1'b1, addr, data, 4'hF, 3'b000, unused, error);
  endtask

  // a held access may not complete while the block is in reset
  always @(negedge clk) begin
    if (!rst_n && pready) begin
      faults++;
      $display("tb_apb cycle %0d: pready high while rst_n is low", clock_count);
    end
  end

endmodule
