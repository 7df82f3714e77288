module axi_mem_slave #(
    parameter int LINE_W = 42,
    parameter int DATA_W = 256,
    parameter int ID_W   = 5,
    parameter int ADDR_W = 48
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [    ID_W-1:0] awid,
    input  logic [  ADDR_W-1:0] awaddr,
    input  logic [         7:0] awlen,
    input  logic [         2:0] awsize,
    input  logic [         1:0] awburst,
    input  logic [         3:0] awcache,
    input  logic [         2:0] awprot,
    input  logic                awvalid,
    output logic                awready,
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    input  logic                wuser,
    input  logic                wvalid,
    output logic                wready,
    output logic [    ID_W-1:0] bid,
    output logic [         1:0] bresp,
    output logic                bvalid,
    input  logic                bready,
    input  logic [    ID_W-1:0] arid,
    input  logic [  ADDR_W-1:0] araddr,
    input  logic [         7:0] arlen,
    input  logic [         2:0] arsize,
    input  logic [         1:0] arburst,
    input  logic [         3:0] arcache,
    input  logic [         2:0] arprot,
    input  logic                arvalid,
    output logic                arready,
    output logic [    ID_W-1:0] rid,
    output logic [  DATA_W-1:0] rdata,
    output logic [         1:0] rresp,
    output logic                rlast,
    output logic                ruser,
    output logic                rvalid,
    input  logic                rready
);

  localparam int OFFSET_W = ADDR_W - LINE_W;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [LINE_W-1:0] line;
    longint            due;
    int                next_beat;
  } read_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [LINE_W-1:0] line;
  } address_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic              user;
    logic              last;
  } beat_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [LINE_W-1:0] line;
    longint            due;
  } response_t;

  typedef struct {
    int                kind;
    logic [LINE_W-1:0] line;
  } error_t;

  // knobs set by the test
  int read_latency_min = 20;
  int read_latency_max = 60;
  int write_latency_min = 5;
  int write_latency_max = 30;
  int r_gap_percent = 20;
  int ready_percent = 80;
  int r_error_percent = 0;
  int b_error_percent = 0;
  bit hold_b = 0;

  // memory, beat data with the poison bit on top
  logic [DATA_W:0] mem[logic [LINE_W:0]];

  // observations for the scoreboard
  read_t reads[$];
  address_t aw_queue[$];
  beat_t w_queue[$];
  response_t responses[$];
  error_t errors_sent[$];
  bit write_open[logic [LINE_W-1:0]];
  bit read_id_open[1<<ID_W];
  bit write_id_open[1<<ID_W];
  bit r_error_sent[1<<ID_W][2];
  bit read_from_memory[1<<ID_W];
  int reads_open;
  int writes_open;
  int max_reads_open;
  int max_writes_open;
  int protocol_errors;
  int writes_done;
  longint now;
  int r_pick;
  int b_pick;

  function automatic logic [DATA_W-1:0] initial_beat(logic [LINE_W-1:0] line, bit beat);
    logic [DATA_W-1:0] value;
    for (int word = 0; word < DATA_W / 32; word++)
    value[word*32+:32] = line[31:0] * 32'h9e3779b1 ^ {line[LINE_W-1:32], beat, 5'(word)} * 32'h85ebca6b;
    return value;
  endfunction

  function automatic logic [DATA_W:0] read_beat(logic [LINE_W-1:0] line, bit beat);
    if (mem.exists({line, beat})) return mem[{line, beat}];
    return {1'b0, initial_beat(line, beat)};
  endfunction

  task automatic protocol_error(string what);
    protocol_errors++;
    if (protocol_errors <= 10) $display("axi slave at %0t: %s", $time, what);
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      aw_queue.delete();
      w_queue.delete();
      responses.delete();
      write_open.delete();
      foreach (read_id_open[i]) read_id_open[i] = 0;
      foreach (write_id_open[i]) write_id_open[i] = 0;
      reads_open  = 0;
      writes_open = 0;
      awready <= 0;
      wready  <= 0;
      arready <= 0;
      rvalid  <= 0;
      bvalid  <= 0;
      now = 0;
    end else begin
      now++;

      // read address
      if (arvalid && arready) begin
        if (arlen != 1 || arsize != 5 || arburst != 2'b01 || arcache != 4'b0011 || arprot != 0)
          protocol_error("read burst fields");
        if (araddr[OFFSET_W-1:0] != 0) protocol_error("read address not line aligned");
        if (read_id_open[arid]) protocol_error($sformatf("read ID %0d reused", arid));
        if (write_open.exists(araddr[ADDR_W-1:OFFSET_W]))
          protocol_error($sformatf("read of line %h with its write open", araddr[ADDR_W-1:OFFSET_W]
                         ));
        read_id_open[arid] = 1;
        read_from_memory[arid] = 1;
        r_error_sent[arid][0] = 0;
        r_error_sent[arid][1] = 0;
        reads.push_back('{arid, araddr[ADDR_W-1:OFFSET_W],
                        now + $urandom_range(read_latency_min, read_latency_max), 0});
        reads_open++;
        if (reads_open > max_reads_open) max_reads_open = reads_open;
        if (reads_open > 32) protocol_error("more than 32 reads open");
      end

      // read data
      if (rvalid && rready) begin
        if (reads[r_pick].next_beat == 1) begin
          read_id_open[reads[r_pick].id] = 0;
          reads.delete(r_pick);
          reads_open--;
        end else begin
          reads[r_pick].next_beat = 1;
        end
      end

      // write address and data, in any order
      if (awvalid && awready) begin
        if (awlen != 1 || awsize != 5 || awburst != 2'b01 || awcache != 4'b0011 || awprot != 0)
          protocol_error("write burst fields");
        if (awaddr[OFFSET_W-1:0] != 0) protocol_error("write address not line aligned");
        if (awid >= 16) protocol_error("write ID above 15");
        aw_queue.push_back('{awid, awaddr[ADDR_W-1:OFFSET_W]});
      end
      if (wvalid && wready) begin
        if (wstrb != '1) protocol_error("partial write strobe");
        w_queue.push_back('{wdata, wuser, wlast});
      end
      if (aw_queue.size() > 0 && w_queue.size() >= 2) begin
        if (w_queue[0].last || !w_queue[1].last) protocol_error("wlast placement");
        if (write_open.exists(aw_queue[0].line))
          protocol_error($sformatf("second write of line %h open", aw_queue[0].line));
        if (write_id_open[aw_queue[0].id]) protocol_error("write ID reused");
        foreach (reads[i])
        if (reads[i].line == aw_queue[0].line) protocol_error("write of a line being read");
        mem[{aw_queue[0].line, 1'b0}] = {w_queue[0].user, w_queue[0].data};
        mem[{aw_queue[0].line, 1'b1}] = {w_queue[1].user, w_queue[1].data};
        write_open[aw_queue[0].line]  = 1;
        write_id_open[aw_queue[0].id] = 1;
        responses.push_back('{aw_queue[0].id, aw_queue[0].line,
                            now + $urandom_range(write_latency_min, write_latency_max)});
        void'(aw_queue.pop_front());
        void'(w_queue.pop_front());
        void'(w_queue.pop_front());
        writes_open++;
        writes_done++;
        if (writes_open > max_writes_open) max_writes_open = writes_open;
        if (writes_open > 16) protocol_error("more than 16 writes open");
      end

      // write response
      if (bvalid && bready) begin
        write_open.delete(responses[b_pick].line);
        write_id_open[responses[b_pick].id] = 0;
        if (bresp[1]) errors_sent.push_back('{4, responses[b_pick].line});
        responses.delete(b_pick);
        writes_open--;
      end

      // next outputs
      awready <= chance(ready_percent);
      wready  <= chance(ready_percent);
      arready <= chance(ready_percent);

      if (!(rvalid && !rready)) begin
        automatic int due[$];
        rvalid <= 0;
        due = reads.find_index(item) with (item.due <= now);
        if (due.size() > 0 && !chance(r_gap_percent)) begin
          automatic logic [DATA_W:0] beat;
          r_pick = due[$urandom_range(due.size()-1)];
          beat   = read_beat(reads[r_pick].line, reads[r_pick].next_beat[0]);
          rvalid <= 1;
          rid <= reads[r_pick].id;
          rlast <= reads[r_pick].next_beat == 1;
          rdata <= beat[DATA_W-1:0];
          ruser <= beat[DATA_W];
          rresp <= 2'b00;
          if (chance(r_error_percent)) begin
            rresp <= $urandom_range(1) ? 2'b10 : 2'b11;
            r_error_sent[reads[r_pick].id][reads[r_pick].next_beat] = 1;
            errors_sent.push_back('{5, reads[r_pick].line});
          end
        end
      end

      if (!(bvalid && !bready)) begin
        automatic int due[$];
        bvalid <= 0;
        due = responses.find_index(item) with (item.due <= now);
        if (due.size() > 0 && !hold_b) begin
          b_pick = due[$urandom_range(due.size()-1)];
          bvalid <= 1;
          bid <= responses[b_pick].id;
          bresp <= chance(b_error_percent) ? 2'b10 : 2'b00;
        end
      end
    end
  end

endmodule
