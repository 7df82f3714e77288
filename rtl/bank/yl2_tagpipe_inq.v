module yl2_tagpipe_inq #(
    parameter SETS   = 512,
    parameter AMO_EN = 1
) (
    input clk,
    input rst_n,

    input         xb_req_valid,
    input [ 61:0] xb_req_hdr,
    input [255:0] xb_req_data,
    input [ 31:0] xb_req_mask,
    input         xb_req_poison,
    input         xb_req_last,

    input         xb_evict_valid,
    input [ 61:0] xb_evict_hdr,
    input [255:0] xb_evict_data,
    input         xb_evict_poison,
    input         xb_evict_last,

    output reg [8:0] bk_req_credit,
    output reg [7:0] bk_evict_credit,

    input         pick_enable_t0,
    input  [ 8:0] gntd_ok_t0,
    input  [ 8:0] gntn_ok_t0,
    output        pick_valid_t0,
    output [ 5:0] pick_slot_t0,
    output [61:0] pick_hdr_t0,
    output        pick_evict_t0,
    output        pick_ecc_replayed_t0,
    output        pick_take_gntd_t0,
    output        pick_take_gntn_t0,

    input       done_valid_t3,
    input [5:0] done_slot_t3,
    input [1:0] done_action_t3,
    input [1:0] done_wait_t3,
    input [5:0] done_entry_t3,
    input       done_ecc_t3,

    input                    ms_retire_valid,
    input [             5:0] ms_retire_idx,
    input [$clog2(SETS)-1:0] ms_retire_set,
    input                    mm_wb_freed,
    input                    svc_set_left_valid,
    input [$clog2(SETS)-1:0] svc_set_left,

    output [511:0] payload_data_t4,
    output [ 63:0] payload_mask_t4,
    output [  1:0] payload_poison_t4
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
  localparam REQ_ROW_W = YL2_LINE_DATA_W + YL2_LINE_STRB_W + YL2_BEATS;
  localparam EVICT_ROW_W = YL2_LINE_DATA_W + YL2_BEATS;
  localparam MASK_LSB = YL2_LINE_DATA_W;
  localparam POISON_LSB = YL2_LINE_DATA_W + YL2_LINE_STRB_W;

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
  reg     [ SLOTS-1:0] occupied;
  reg     [ SLOTS-1:0] arrived;
  reg     [ SLOTS-1:0] ecc_replayed;
  reg     [ SLOTS-1:0] need_gntd;
  reg     [ SLOTS-1:0] need_gntn;
  reg     [       1:0] phase                                               [0:SLOTS-1];
  reg     [       1:0] wait_kind                                           [0:SLOTS-1];
  reg     [       5:0] wait_entry                                          [0:SLOTS-1];
  reg     [      61:0] header                                              [0:SLOTS-1];
  // older[i][j] is set when slot j arrived before slot i
  reg     [ SLOTS-1:0] older                                               [0:SLOTS-1];

  // arrivals on the request lane
  reg                  req_open;
  reg     [SLOT_W-1:0] req_open_slot;
  wire    [       3:0] req_source = xb_req_hdr[YL2_REQ_SRC_LSB+:YL2_SRC_W];
  reg     [SLOT_W-1:0] req_new_slot;

  wire    [SLOT_W-1:0] req_base = {2'b00, req_source} * SLOTS_PER_SOURCE;
  reg     [SLOT_W-1:0] candidate;
  integer              free_slot;
  always @(*) begin
    req_new_slot = {SLOT_W{1'b0}};
    for (free_slot = YL2_REQ_SLOTS - 1; free_slot >= 0; free_slot = free_slot - 1) begin
      candidate = req_base + free_slot[SLOT_W-1:0];
      if (!occupied[candidate]) req_new_slot = candidate;
    end
  end

  wire              req_start = xb_req_valid && !req_open;
  wire [SLOT_W-1:0] req_slot = req_open ? req_open_slot : req_new_slot;
  wire              req_beat = req_open ? 1'b1 : (xb_req_last ? xb_req_hdr[5] : 1'b0);

  // arrivals on the eviction lane
  reg               evict_open;
  reg  [SLOT_W-1:0] evict_open_slot;
  wire [       3:0] evict_source = xb_evict_hdr[YL2_REQ_SRC_LSB+:YL2_SRC_W];
  wire [       2:0] evict_core = evict_source[2:0];
  wire              unused_evict_source = evict_source[3];
  wire [SLOT_W-1:0] evict_pair = REQ_SLOTS + {2'b00, evict_core, 1'b0};
  wire [SLOT_W-1:0] evict_new_slot = occupied[evict_pair] ? evict_pair + 6'd1 : evict_pair;
  wire              evict_start = xb_evict_valid && !evict_open;
  wire [SLOT_W-1:0] evict_slot = evict_open ? evict_open_slot : evict_new_slot;
  wire              evict_beat = evict_open;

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
      credit_ok[check] = (!need_gntd[check] || gntd_ok_t0[source_of(check)]) &&
          (!need_gntn[check] || gntn_ok_t0[source_of(check)]);
      case (wait_kind[check])
        WAIT_ENTRY: wake[check] = ms_retire_valid && (ms_retire_idx == wait_entry[check]);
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

  reg [SLOTS-1:0] ready_eligible;
  reg [SLOTS-1:0] queued_eligible;
  integer state;
  always @(*) begin
    for (state = 0; state < SLOTS; state = state + 1) begin
      ready_eligible[state] = occupied[state] && arrived[state] &&
          (phase[state] == PHASE_READY) && credit_ok[state];
      queued_eligible[state] = occupied[state] && arrived[state] &&
          (phase[state] == PHASE_QUEUED) && credit_ok[state];
    end
  end

  // oldest woken request
  reg [SLOTS-1:0] replay_pick;
  integer replay;
  always @(*) begin
    for (replay = 0; replay < SLOTS; replay = replay + 1) begin
      replay_pick[replay] = ready_eligible[replay] &&
          ((ready_eligible & older[replay]) == {SLOTS{1'b0}});
    end
  end

  // oldest queued request per source
  reg [SLOTS-1:0] source_pick;
  reg [SLOTS-1:0] group_mask;
  reg [YL2_SRCS-1:0] source_request;
  integer source;
  integer member;
  always @(*) begin
    source_pick = {SLOTS{1'b0}};
    group_mask  = {SLOTS{1'b0}};
    for (source = 0; source < YL2_SRCS; source = source + 1) begin
      group_mask = {{SLOTS - YL2_REQ_SLOTS{1'b0}}, {YL2_REQ_SLOTS{1'b1}}} << (source * YL2_REQ_SLOTS);
      source_request[source] = |(queued_eligible & group_mask);
      for (member = 0; member < YL2_REQ_SLOTS; member = member + 1) begin
        source_pick[source*YL2_REQ_SLOTS+member] = queued_eligible[source*YL2_REQ_SLOTS+member] &&
            ((queued_eligible & group_mask & older[source*YL2_REQ_SLOTS+member]) == {SLOTS{1'b0}});
      end
    end
  end

  // older queued eviction per core
  reg [SLOTS-1:0] core_pick;
  reg [YL2_CORES-1:0] core_request;
  integer core;
  integer first;
  always @(*) begin
    core_pick = {SLOTS{1'b0}};
    for (core = 0; core < YL2_CORES; core = core + 1) begin
      first = REQ_SLOTS + core * YL2_EVICT_SLOTS;
      core_request[core] = queued_eligible[first] || queued_eligible[first+1];
      core_pick[first] = queued_eligible[first] &&
          !(queued_eligible[first+1] && older[first][first+1]);
      core_pick[first+1] = queued_eligible[first+1] && !core_pick[first];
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
  reg [3:0] owner;
  integer winner;
  always @(*) begin
    for (winner = 0; winner < SLOTS; winner = winner + 1) begin
      owner = source_of(winner);
      new_pick[winner] = (winner < REQ_SLOTS) && source_pick[winner] && source_grant[owner];
      evict_pick[winner] = (winner >= REQ_SLOTS) && core_pick[winner] && core_grant[owner[2:0]];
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
  assign pick_take_gntd_t0    = pick_valid_t0 && (|(pick & need_gntd));
  assign pick_take_gntn_t0    = pick_valid_t0 && (|(pick & need_gntn));

  // slot state update
  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied        <= {SLOTS{1'b0}};
      arrived         <= {SLOTS{1'b0}};
      ecc_replayed    <= {SLOTS{1'b0}};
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
        older[slot]      <= {SLOTS{1'b0}};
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
      end

      // age order, columns of new slots are cleared before their rows are set
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (req_start) older[slot][req_slot] <= 1'b0;
        if (evict_start) older[slot][evict_slot] <= 1'b0;
      end
      if (req_start) older[req_slot] <= occupied & ~(SLOT_ONE << req_slot);
      if (evict_start) begin
        older[evict_slot] <= (occupied & ~(SLOT_ONE << evict_slot)) |
            (req_start ? (SLOT_ONE << req_slot) : {SLOTS{1'b0}});
      end

      // request lane
      if (xb_req_valid) begin
        if (req_start) begin
          occupied[req_slot]     <= 1'b1;
          ecc_replayed[req_slot] <= 1'b0;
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

  // payload arrays
  wire [  REQ_ROW_W-1:0] req_row_data;
  wire [  REQ_ROW_W-1:0] req_row_mask;
  wire [EVICT_ROW_W-1:0] evict_row_data;
  wire [EVICT_ROW_W-1:0] evict_row_mask;
  wire [  REQ_ROW_W-1:0] req_read;
  wire [EVICT_ROW_W-1:0] evict_read;

  // a message's first beat also clears the byte mask and poison of the other beat
  assign req_row_data = {
    req_beat ? {xb_req_poison, 1'b0} : {1'b0, xb_req_poison},
    req_beat ? {xb_req_mask, 32'd0} : {32'd0, xb_req_mask},
    xb_req_data,
    xb_req_data
  };
  assign req_row_mask = {
    req_open ? {req_beat, !req_beat} : 2'b11,
    req_open ? {{32{req_beat}}, {32{!req_beat}}} : {64{1'b1}},
    {256{req_beat}},
    {256{!req_beat}}
  };
  assign evict_row_data = {
    evict_beat ? {xb_evict_poison, 1'b0} : {1'b0, xb_evict_poison}, xb_evict_data, xb_evict_data
  };
  assign evict_row_mask = {
    evict_open ? {evict_beat, !evict_beat} : 2'b11, {256{evict_beat}}, {256{!evict_beat}}
  };

  wire              read_evict = (done_slot_t3 >= REQ_SLOTS);
  wire [SLOT_W-1:0] evict_read_offset = done_slot_t3 - REQ_SLOTS[SLOT_W-1:0];
  wire [SLOT_W-1:0] evict_write_offset = evict_slot - REQ_SLOTS[SLOT_W-1:0];
  wire [       1:0] unused_offset_bits = evict_read_offset[5:4] | evict_write_offset[5:4];
  reg               read_evict_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_evict_q <= 1'b0;
    end else if (done_valid_t3) begin
      read_evict_q <= read_evict;
    end
  end

  yl2_ram_1r1w #(
      .WIDTH(REQ_ROW_W),
      .DEPTH(REQ_SLOTS)
  ) u_req_payload (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (done_valid_t3 && !read_evict),
      .raddr(done_slot_t3),
      .rdata(req_read),
      .wen  (xb_req_valid),
      .waddr(req_slot),
      .wdata(req_row_data),
      .wmask(req_row_mask)
  );

  yl2_ram_1r1w #(
      .WIDTH(EVICT_ROW_W),
      .DEPTH(EVICT_SLOTS)
  ) u_evict_payload (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (done_valid_t3 && read_evict),
      .raddr(evict_read_offset[3:0]),
      .rdata(evict_read),
      .wen  (xb_evict_valid),
      .waddr(evict_write_offset[3:0]),
      .wdata(evict_row_data),
      .wmask(evict_row_mask)
  );

  assign payload_data_t4 = read_evict_q ? evict_read[YL2_LINE_DATA_W-1:0] :
      req_read[YL2_LINE_DATA_W-1:0];
  assign payload_mask_t4 = read_evict_q ? {YL2_LINE_STRB_W{1'b1}} :
      req_read[MASK_LSB+:YL2_LINE_STRB_W];
  assign payload_poison_t4 = read_evict_q ? evict_read[YL2_LINE_DATA_W+:YL2_BEATS] :
      req_read[POISON_LSB+:YL2_BEATS];

endmodule
