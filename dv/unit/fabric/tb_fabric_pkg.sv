package tb_fabric_pkg;

  localparam int CORES = 8;
  localparam int SRCS = 9;
  localparam int BANKS = 4;
  localparam int REQ_SLOTS = 4;
  localparam int EVICT_SLOTS = 2;
  localparam int SNP_SLOTS = 2;
  localparam int GNTD_SLOTS = 2;
  localparam int GNTN_SLOTS = 4;
  localparam int ACK_WINDOW = 8;

  typedef enum int {
    CMD_GNTD,
    CMD_GNTN,
    CMD_SNP
  } cmd_kind_e;

  typedef struct packed {
    logic [61:0]  hdr;
    logic [255:0] data;
    logic [31:0]  mask;
    logic         poison;
    logic         last;
  } req_beat_t;

  typedef struct packed {
    logic [46:0]  hdr;
    logic [255:0] data;
    logic         poison;
    logic         last;
  } srsp_beat_t;

  typedef struct packed {
    logic [41:0]       line;
    logic [3:0]        opcode;
    logic [1:0]        state;
    logic              error;
    logic [1:0][255:0] data;
    logic [1:0]        poison;
  } gnt_t;

  typedef struct packed {
    logic [41:0] line;
    logic        opcode;
    longint      sent;
  } snp_t;

  typedef struct packed {
    logic [41:0] line;
    longint      sent;
    logic        delivered;
  } pending_t;

  typedef struct packed {
    int          kind;
    logic [3:0]  dest;
    logic [7:0]  targets;
    logic [41:0] line;
    logic [3:0]  opcode;
    logic [1:0]  state;
    logic        snp_opcode;
  } cmd_t;

  // expected traffic, filled by the sender and checked by the receiver
  req_beat_t exp_req[SRCS][BANKS][$];
  req_beat_t exp_evict[CORES][BANKS][$];
  srsp_beat_t exp_srsp[CORES][BANKS][$];
  gnt_t exp_gntd[BANKS][SRCS][$];
  gnt_t exp_gntn[BANKS][SRCS][$];
  snp_t exp_snp[BANKS][CORES][$];

  // prefetches a bank may receive once each, in any order, and lines none may receive
  req_beat_t exp_pf[SRCS][$];
  bit pf_forbidden[SRCS][logic [41:0]];
  longint pf_seen_at[SRCS][logic [41:0]];
  longint req_seen_at[SRCS][logic [47:0]];

  // miss entries in use as each bank model reports them to the prefetchers
  logic [5:0] mshr_busy[BANKS] = '{default: '0};

  // S and E grants sent to a core and not yet acknowledged
  pending_t pending[CORES][$];

  // directed responses, sent in order by each bank model
  cmd_t cmds[BANKS][$];

  // bank models report when every slot and credit is back
  bit bank_quiet[BANKS];

  // knobs
  bit bank_random = 0;
  int bank_send_pct = 30;
  int slot_hold_max = 20;
  int init_cycles_max = 40;
  bit ack_hold[CORES];
  int ack_delay_max = 12;

  // results
  longint cycle = 0;
  int errors = 0;
  longint count_req_beats = 0;
  longint count_pf_beats = 0;
  longint count_evict_beats = 0;
  longint count_srsp_beats = 0;
  longint count_gnt_beats = 0;
  longint count_snoops = 0;
  longint count_acks = 0;
  longint snp_seen_at[CORES][logic [41:0]];
  longint gnt_seen_at[CORES][logic [41:0]];
  longint ack_sent_at[CORES][logic [41:0]];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic bit all_idle();
    for (int s = 0; s < SRCS; s++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (exp_req[s][b].size() != 0) return 0;
        if (b == 0 && exp_pf[s].size() != 0) return 0;
        if (exp_gntd[b][s].size() != 0) return 0;
        if (exp_gntn[b][s].size() != 0) return 0;
      end
    end
    for (int c = 0; c < CORES; c++) begin
      if (pending[c].size() != 0) return 0;
      for (int b = 0; b < BANKS; b++) begin
        if (exp_evict[c][b].size() != 0) return 0;
        if (exp_srsp[c][b].size() != 0) return 0;
        if (exp_snp[b][c].size() != 0) return 0;
      end
    end
    for (int b = 0; b < BANKS; b++) if (cmds[b].size() != 0) return 0;
    return 1;
  endfunction

endpackage
