package tb_pkg;

  localparam int CORES = 8;
  localparam int BANKS = 4;

  // request opcodes
  localparam logic [3:0] OPC_READ_SHARED = 4'd0;
  localparam logic [3:0] OPC_READ_UNIQUE = 4'd1;
  localparam logic [3:0] OPC_UPGRADE = 4'd2;
  localparam logic [3:0] OPC_EVICT_CLEAN = 4'd3;
  localparam logic [3:0] OPC_EVICT_DIRTY = 4'd4;
  localparam logic [3:0] OPC_READ_UNCACHED = 4'd5;
  localparam logic [3:0] OPC_WRITE_UNCACHED = 4'd6;
  localparam logic [3:0] OPC_ATOMIC = 4'd7;

  // atomic operations
  localparam int AMO_SWAP = 0;
  localparam int AMO_ADD = 1;
  localparam int AMO_AND = 2;
  localparam int AMO_OR = 3;
  localparam int AMO_XOR = 4;
  localparam int AMO_MIN = 5;
  localparam int AMO_MAX = 6;
  localparam int AMO_MINU = 7;
  localparam int AMO_MAXU = 8;

  // L1 line states
  localparam int ST_I = 0;
  localparam int ST_S = 1;
  localparam int ST_E = 2;
  localparam int ST_M = 3;

  // commands for the L1 models
  localparam int CMD_LOAD = 0;
  localparam int CMD_STORE = 1;
  localparam int CMD_READ_UNCACHED = 2;
  localparam int CMD_WRITE_UNCACHED = 3;
  localparam int CMD_ATOMIC = 4;
  localparam int CMD_EVICT = 5;
  localparam int CMD_FLUSH = 6;
  localparam int CMD_EVICT_ANYWAY = 7;

  typedef struct packed {
    logic [3:0]  kind;
    logic [47:0] addr;
    logic [63:0] mask;
    logic        two_beats;
    logic [3:0]  amo_op;
    logic        amo_size;
    logic [63:0] operand;
    logic        dirty;
  } cmd_t;

  cmd_t cmd_queue[CORES][$];

  // stimulus knobs, per core
  bit random_on[CORES];
  int issue_pct[CORES];
  int load_pct[CORES];
  int store_pct[CORES];
  int evict_pct[CORES];
  int read_uncached_pct[CORES];
  int write_uncached_pct[CORES];
  int atomic_pct[CORES];
  int snoop_ready_pct[CORES];
  int grant_ready_pct[CORES];
  int ack_delay_max[CORES];
  bit grant_hold[CORES];
  int capacity[CORES];
  int max_outstanding[CORES];

  logic [63:0] last_load[CORES];

  // shared line pool of the random stimulus
  logic [41:0] pool[$];

  int seed = 1;
  int amo_enabled = 1;
  longint cycle = 0;

  // reference model
  import "DPI-C" function void yl2_ref_init(
    input int seed,
    input int amo_en
  );
  import "DPI-C" function void yl2_ref_cycle(input longint now);
  import "DPI-C" function int yl2_ref_errors();
  import "DPI-C" function void yl2_ref_fail(
    input int core,
    input longint addr,
    input string text
  );
  import "DPI-C" function void yl2_ref_issue(
    input int core,
    input int opcode,
    input longint addr,
    input bit [511:0] data,
    input bit [63:0] mask,
    input int amo_op,
    input int amo_size
  );
  import "DPI-C" function void yl2_ref_grant(
    input int core,
    input longint line,
    input int opcode,
    input int state,
    input int has_data,
    input int error,
    input bit [511:0] data,
    input int poison
  );
  import "DPI-C" function void yl2_ref_snoop(
    input int core,
    input longint line,
    input int opcode,
    input int state_after,
    input int has_data
  );
  import "DPI-C" function void yl2_ref_owner_line(
    input int core,
    input longint line,
    input bit [511:0] data,
    input int poison
  );
  import "DPI-C" function void yl2_ref_load(
    input int core,
    input longint addr,
    input longint value,
    input int poison
  );
  import "DPI-C" function int yl2_ref_l1_state(
    input int core,
    input longint line
  );
  import "DPI-C" function int yl2_ref_line_count();
  import "DPI-C" function longint yl2_ref_line_at(input int index);
  import "DPI-C" function void yl2_ref_poison_beats(
    input longint line,
    input int beats
  );
  import "DPI-C" function void yl2_ref_final(
    input longint line,
    input bit [511:0] data,
    input int poison,
    input int check_poison,
    input string where
  );

  function automatic void default_knobs();
    for (int core = 0; core < CORES; core++) begin
      random_on[core] = 1'b0;
      issue_pct[core] = 50;
      load_pct[core] = 40;
      store_pct[core] = 35;
      evict_pct[core] = 5;
      read_uncached_pct[core] = 8;
      write_uncached_pct[core] = 6;
      atomic_pct[core] = 6;
      snoop_ready_pct[core] = 100;
      grant_ready_pct[core] = 100;
      ack_delay_max[core] = 0;
      grant_hold[core] = 1'b0;
      capacity[core] = 64;
      max_outstanding[core] = 8;
      cmd_queue[core].delete();
    end
    pool.delete();
  endfunction

  function automatic void push(input int core, input int kind, input logic [47:0] addr);
    cmd_t command;
    command = '0;
    command.kind = 4'(kind);
    command.addr = addr;
    command.mask = '1;
    command.two_beats = 1'b1;
    cmd_queue[core].push_back(command);
  endfunction

  function automatic void push_write(input int core, input logic [47:0] addr,
                                     input logic [63:0] mask, input bit two_beats);
    cmd_t command;
    command = '0;
    command.kind = 4'(CMD_WRITE_UNCACHED);
    command.addr = addr;
    command.mask = mask;
    command.two_beats = two_beats;
    cmd_queue[core].push_back(command);
  endfunction

  function automatic void push_atomic(input int core, input logic [47:0] addr, input int op,
                                      input bit size64, input logic [63:0] operand);
    cmd_t command;
    command = '0;
    command.kind = 4'(CMD_ATOMIC);
    command.addr = addr;
    command.amo_op = 4'(op);
    command.amo_size = size64;
    command.operand = operand;
    cmd_queue[core].push_back(command);
  endfunction

  function automatic void push_evict_anyway(input int core, input logic [47:0] addr,
                                            input bit dirty);
    cmd_t command;
    command = '0;
    command.kind = 4'(CMD_EVICT_ANYWAY);
    command.addr = addr;
    command.dirty = dirty;
    cmd_queue[core].push_back(command);
  endfunction

  // line address from bank, set and tag
  function automatic logic [41:0] make_line(input int bank, input int set, input longint tag,
                                            input int set_bits);
    logic [41:0] line;
    line = 42'(tag) << (2 + set_bits);
    line |= 42'(set) << 2;
    line |= 42'(bank);
    return line;
  endfunction

endpackage
