module yl2_tagpipe_slot #(
    parameter SETS   = 512,
    parameter AMO_EN = 1
) (
    input clk,
    input rst_n,

    input        xb_req_valid,
    input [61:0] xb_req_hdr,
    input        xb_req_last,

    input        xb_evict_valid,
    input [61:0] xb_evict_hdr,
    input        xb_evict_last,

    output reg [8:0] bk_req_credit,
    output reg [7:0] bk_evict_credit,

    input         pick_enable_t0,
    input  [ 8:0] gntd_ok_t0,
    input  [ 8:0] gntn_ok_t0,
    input  [ 8:0] block_t0,
    output        pick_valid_t0,
    output [ 5:0] pick_slot_t0,
    output [61:0] pick_hdr_t0,
    output        pick_evict_t0,
    output        pick_ecc_replayed_t0,
    output        pick_owner_t0,
    output        pick_take_gntd_t0,
    output        pick_take_gntn_t0,

    input       done_valid_t3,
    input [5:0] done_slot_t3,
    input [1:0] done_action_t3,
    input [1:0] done_wait_t3,
    input [5:0] done_entry_t3,
    input       done_ecc_t3,
    input       done_owner_t3,

    input                    ms_retire_valid,
    input [             5:0] ms_retire_idx,
    input [$clog2(SETS)-1:0] ms_retire_set,
    input                    ms_held_valid,
    input [             5:0] ms_held_idx,
    input                    mm_wb_freed,
    input                    svc_set_left_valid,
    input [$clog2(SETS)-1:0] svc_set_left,

    output reg [51:0] occupied,
    output            req_start,
    output     [ 5:0] req_slot,
    output reg        req_open,
    output            req_beat,
    output            evict_start,
    output     [ 5:0] evict_slot,
    output reg        evict_open,
    output reg [51:0] ready_eligible,
    output reg [51:0] queued_eligible,
    output reg [51:0] owner,
    input      [51:0] replay_pick,
    input      [51:0] source_pick,
    input      [51:0] core_pick
);

  // the shared constants are included whole
  /* verilator lint_off UNUSEDPARAM */
  `include "yl2_defs.vh"
  `include "yl2_tagpipe_func.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SW = $clog2(SETS);
  localparam REQ_SLOTS = YL2_SRCS * YL2_REQ_SLOTS;
  localparam EVICT_SLOTS = YL2_CORES * YL2_EVICT_SLOTS;
  localparam SLOTS = REQ_SLOTS + EVICT_SLOTS;
  localparam SLOT_W = 6;
  localparam SLOT_SPACE = 1 << SLOT_W;

  localparam [1:0] PHASE_QUEUED = 2'd0;
  localparam [1:0] PHASE_PIPE = 2'd1;
  localparam [1:0] PHASE_PARKED = 2'd2;
  localparam [1:0] PHASE_READY = 2'd3;

  localparam [SLOTS-1:0] SLOT_ONE = 1;
  localparam [SLOT_W-1:0] SLOTS_PER_SOURCE = YL2_REQ_SLOTS;
  localparam [SLOTS-1:0] EVICT_SLOT_MASK = {{EVICT_SLOTS{1'b1}}, {REQ_SLOTS{1'b0}}};

  function automatic [SLOT_W-1:0] slot_index;
    input [SLOTS-1:0] onehot;
    integer slot;
    begin
      slot_index = {SLOT_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (onehot[slot]) slot_index = slot_index | slot[SLOT_W-1:0];
      end
    end
  endfunction

  function automatic [3:0] source_of;
    input integer slot;
    integer group;
    begin
      source_of = 4'd0;
      for (group = 0; group < YL2_SRCS; group = group + 1) begin
        if (slot >= group * YL2_REQ_SLOTS && slot < (group + 1) * YL2_REQ_SLOTS) begin
          source_of = group[3:0];
        end
      end
      for (group = 0; group < YL2_CORES; group = group + 1) begin
        if (slot >= REQ_SLOTS + group * YL2_EVICT_SLOTS &&
            slot < REQ_SLOTS + (group + 1) * YL2_EVICT_SLOTS) begin
          source_of = group[3:0];
        end
      end
    end
  endfunction

  // slot state
  reg     [     SLOTS-1:0] arrived;
  reg     [     SLOTS-1:0] ecc_replayed;
  reg     [     SLOTS-1:0] need_gntd;
  reg     [     SLOTS-1:0] need_gntn;
  reg     [           1:0] phase                                                    [0:SLOTS-1];
  reg     [           1:0] wait_kind                                                [0:SLOTS-1];
  reg     [           5:0] wait_entry                                               [0:SLOTS-1];
  reg     [          61:0] header                                                   [0:SLOTS-1];

  // A source field past the last source would index past the slots, so the
  // slot numbers above them read as taken and are never chosen.
  wire    [SLOT_SPACE-1:0] occupied_padded = {{SLOT_SPACE - SLOTS{1'b1}}, occupied};

  // arrivals on the request lane
  reg     [    SLOT_W-1:0] req_open_slot;
  wire    [           3:0] req_source = xb_req_hdr[YL2_REQ_SRC_LSB+:YL2_SRC_W];
  reg     [    SLOT_W-1:0] req_new_slot;

  wire    [    SLOT_W-1:0] req_base = {2'b00, req_source} * SLOTS_PER_SOURCE;
  reg     [    SLOT_W-1:0] candidate;
  integer                  free_slot;
  always @(*) begin
    req_new_slot = {SLOT_W{1'b0}};
    for (free_slot = YL2_REQ_SLOTS - 1; free_slot >= 0; free_slot = free_slot - 1) begin
      candidate = req_base + free_slot[SLOT_W-1:0];
      if (!occupied_padded[candidate]) req_new_slot = candidate;
    end
  end

  assign req_start = xb_req_valid && !req_open;
  assign req_slot  = req_open ? req_open_slot : req_new_slot;
  assign req_beat  = req_open ? 1'b1 : (xb_req_last ? xb_req_hdr[5] : 1'b0);

  // arrivals on the eviction lane
  reg  [SLOT_W-1:0] evict_open_slot;
  wire [       3:0] evict_source = xb_evict_hdr[YL2_REQ_SRC_LSB+:YL2_SRC_W];
  wire [       2:0] evict_core = evict_source[2:0];
  wire              unused_evict_source = evict_source[3];
  wire [SLOT_W-1:0] evict_pair = REQ_SLOTS + {2'b00, evict_core, 1'b0};
  wire [SLOT_W-1:0] evict_new_slot = occupied[evict_pair] ? evict_pair + 6'd1 : evict_pair;
  assign evict_start = xb_evict_valid && !evict_open;
  assign evict_slot  = evict_open ? evict_open_slot : evict_new_slot;

  // credits needed by an opcode
  function automatic need_data_credit;
    input [3:0] opcode;
    begin
      case (opcode)
        YL2_OPC_READ_SHARED, YL2_OPC_READ_UNIQUE, YL2_OPC_UPGRADE, YL2_OPC_READ_UNCACHED:
        need_data_credit = 1'b1;
        YL2_OPC_ATOMIC: need_data_credit = (AMO_EN != 0);
        default: need_data_credit = 1'b0;
      endcase
    end
  endfunction

  function automatic need_dataless_credit;
    input [3:0] opcode;
    begin
      case (opcode)
        YL2_OPC_UPGRADE, YL2_OPC_EVICT_CLEAN, YL2_OPC_EVICT_DIRTY, YL2_OPC_WRITE_UNCACHED:
        need_dataless_credit = 1'b1;
        YL2_OPC_ATOMIC: need_dataless_credit = (AMO_EN == 0);
        default: need_dataless_credit = 1'b0;
      endcase
    end
  endfunction

  // eligibility
  reg [SLOTS-1:0] credit_ok;
  reg [SLOTS-1:0] wake;
  integer check;
  always @(*) begin
    for (check = 0; check < SLOTS; check = check + 1) begin
      // the requester of a held entry replays on the credit that the entry holds
      credit_ok[check] = owner[check] ? !block_t0[source_of(check)] :
          ((!need_gntd[check] || gntd_ok_t0[source_of(check)]) &&
           (!need_gntn[check] || gntn_ok_t0[source_of(check)]));
      case (wait_kind[check])
        WAIT_ENTRY:
        wake[check] = (ms_retire_valid && (ms_retire_idx == wait_entry[check])) ||
            (ms_held_valid && (ms_held_idx == wait_entry[check]));
        WAIT_ANY: wake[check] = ms_retire_valid;
        WAIT_SET:
        wake[check] = (ms_retire_valid &&
            (ms_retire_set == header[check][YL2_OFFSET_W+YL2_BANK_W+:SW])) ||
            (svc_set_left_valid && (svc_set_left == header[check][YL2_OFFSET_W+YL2_BANK_W+:SW]));
        WAIT_WB: wake[check] = mm_wb_freed;
        default: wake[check] = 1'b0;
      endcase
    end
  end

  integer state;
  always @(*) begin
    for (state = 0; state < SLOTS; state = state + 1) begin
      ready_eligible[state] = occupied[state] && arrived[state] &&
          (phase[state] == PHASE_READY) && credit_ok[state];
      queued_eligible[state] = occupied[state] && arrived[state] &&
          (phase[state] == PHASE_QUEUED) && credit_ok[state];
    end
  end

  // sources and cores with a queued request
  reg [YL2_SRCS-1:0] source_request;
  reg [YL2_CORES-1:0] core_request;
  integer source;
  integer core;
  always @(*) begin
    for (source = 0; source < YL2_SRCS; source = source + 1) begin
      source_request[source] = |queued_eligible[source*YL2_REQ_SLOTS+:YL2_REQ_SLOTS];
    end
    for (core = 0; core < YL2_CORES; core = core + 1) begin
      core_request[core] = |queued_eligible[REQ_SLOTS+core*YL2_EVICT_SLOTS+:YL2_EVICT_SLOTS];
    end
  end

  wire [YL2_SRCS-1:0] source_grant;
  wire [YL2_CORES-1:0] core_grant;
  wire source_grant_valid;
  wire core_grant_valid;
  wire [3:0] unused_source_idx;
  wire [2:0] unused_core_idx;
  wire any_replay = |replay_pick;
  wire advance_evict = pick_enable_t0 && !any_replay && core_grant_valid;
  wire advance_new = pick_enable_t0 && !any_replay && !core_grant_valid && source_grant_valid;

  yl2_rr_arb #(
      .N(YL2_SRCS)
  ) u_source_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (source_request),
      .advance    (advance_new),
      .grant      (source_grant),
      .grant_valid(source_grant_valid),
      .grant_idx  (unused_source_idx)
  );

  yl2_rr_arb #(
      .N(YL2_CORES)
  ) u_core_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (core_request),
      .advance    (advance_evict),
      .grant      (core_grant),
      .grant_valid(core_grant_valid),
      .grant_idx  (unused_core_idx)
  );

  // winner
  reg [SLOTS-1:0] new_pick;
  reg [SLOTS-1:0] evict_pick;
  reg [3:0] slot_source;
  integer winner;
  always @(*) begin
    for (winner = 0; winner < SLOTS; winner = winner + 1) begin
      slot_source = source_of(winner);
      new_pick[winner] = (winner < REQ_SLOTS) && source_pick[winner] && source_grant[slot_source];
      evict_pick[winner] = (winner >= REQ_SLOTS) && core_pick[winner] && core_grant[slot_source[2:0]];
    end
  end

  wire [SLOTS-1:0] pick = any_replay ? (replay_pick & (~replay_pick + SLOT_ONE)) :
                          core_grant_valid ? evict_pick : new_pick;

  reg [61:0] pick_header;
  integer chosen;
  always @(*) begin
    pick_header = 62'd0;
    for (chosen = 0; chosen < SLOTS; chosen = chosen + 1) begin
      if (pick[chosen]) pick_header = pick_header | header[chosen];
    end
  end

  assign pick_valid_t0        = pick_enable_t0 && (|pick);
  assign pick_slot_t0         = slot_index(pick);
  assign pick_hdr_t0          = pick_header;
  assign pick_evict_t0        = |(pick & EVICT_SLOT_MASK);
  assign pick_ecc_replayed_t0 = |(pick & ecc_replayed);
  assign pick_owner_t0        = pick_valid_t0 && (|(pick & owner));
  assign pick_take_gntd_t0    = pick_valid_t0 && (|(pick & need_gntd & ~owner));
  assign pick_take_gntn_t0    = pick_valid_t0 && (|(pick & need_gntn & ~owner));

  // slot state update
  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied        <= {SLOTS{1'b0}};
      arrived         <= {SLOTS{1'b0}};
      ecc_replayed    <= {SLOTS{1'b0}};
      owner           <= {SLOTS{1'b0}};
      need_gntd       <= {SLOTS{1'b0}};
      need_gntn       <= {SLOTS{1'b0}};
      req_open        <= 1'b0;
      req_open_slot   <= {SLOT_W{1'b0}};
      evict_open      <= 1'b0;
      evict_open_slot <= {SLOT_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        phase[slot]      <= PHASE_QUEUED;
        wait_kind[slot]  <= WAIT_ENTRY;
        wait_entry[slot] <= 6'd0;
        header[slot]     <= 62'd0;
      end
    end else begin
      // wake parked requests
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (phase[slot] == PHASE_PARKED && wake[slot]) phase[slot] <= PHASE_READY;
      end

      // chosen at T0
      if (pick_valid_t0) phase[pick_slot_t0] <= PHASE_PIPE;

      // outcome of T3
      if (done_valid_t3) begin
        case (done_action_t3)
          ACT_FREE:   occupied[done_slot_t3] <= 1'b0;
          ACT_PARK: begin
            phase[done_slot_t3]      <= PHASE_PARKED;
            wait_kind[done_slot_t3]  <= done_wait_t3;
            wait_entry[done_slot_t3] <= done_entry_t3;
          end
          ACT_REPLAY: phase[done_slot_t3] <= PHASE_READY;
          default:    phase[done_slot_t3] <= PHASE_READY;
        endcase
        if (done_ecc_t3) ecc_replayed[done_slot_t3] <= 1'b1;
        owner[done_slot_t3] <= done_owner_t3;
      end

      // request lane
      if (xb_req_valid) begin
        if (req_start) begin
          occupied[req_slot]     <= 1'b1;
          ecc_replayed[req_slot] <= 1'b0;
          owner[req_slot]        <= 1'b0;
          phase[req_slot]        <= PHASE_QUEUED;
          header[req_slot]       <= xb_req_hdr;
          need_gntd[req_slot]    <= need_data_credit(xb_req_hdr[YL2_REQ_OPC_LSB+:YL2_OPC_W]);
          need_gntn[req_slot]    <= need_dataless_credit(xb_req_hdr[YL2_REQ_OPC_LSB+:YL2_OPC_W]);
        end
        arrived[req_slot] <= xb_req_last;
        req_open          <= !xb_req_last;
        req_open_slot     <= req_slot;
      end

      // eviction lane
      if (xb_evict_valid) begin
        if (evict_start) begin
          occupied[evict_slot]     <= 1'b1;
          ecc_replayed[evict_slot] <= 1'b0;
          phase[evict_slot]        <= PHASE_QUEUED;
          header[evict_slot]       <= xb_evict_hdr;
          need_gntd[evict_slot]    <= 1'b0;
          need_gntn[evict_slot]    <= 1'b1;
        end
        arrived[evict_slot] <= xb_evict_last;
        evict_open          <= !xb_evict_last;
        evict_open_slot     <= evict_slot;
      end
    end
  end

  // input credits return one cycle after the slot frees
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_req_credit   <= 9'd0;
      bk_evict_credit <= 8'd0;
    end else begin
      bk_req_credit   <= 9'd0;
      bk_evict_credit <= 8'd0;
      if (done_valid_t3 && done_action_t3 == ACT_FREE) begin
        if (done_slot_t3 < REQ_SLOTS) begin
          bk_req_credit[done_slot_t3/YL2_REQ_SLOTS] <= 1'b1;
        end else begin
          bk_evict_credit[(done_slot_t3-REQ_SLOTS)/YL2_EVICT_SLOTS] <= 1'b1;
        end
      end
    end
  end

endmodule
