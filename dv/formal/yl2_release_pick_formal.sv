module yl2_release_pick_formal (
    input clk,
    input rst_n,

    // arrivals
    input        xb_req_valid,
    input [61:0] xb_req_hdr,
    input        xb_req_last,
    input        xb_evict_valid,
    input [61:0] xb_evict_hdr,
    input        xb_evict_last,

    // T0
    input       pick_enable_t0,
    input [8:0] gntd_ok_t0,
    input [8:0] gntn_ok_t0,
    input [8:0] block_t0,

    // T3 outcomes
    input       done_valid_t3,
    input [5:0] done_slot_t3,
    input [1:0] done_action_t3,
    input [1:0] done_wait_t3,
    input [5:0] done_entry_t3,
    input       done_ecc_t3,
    input       done_owner_t3,

    // wake events
    input       ms_retire_valid,
    input [5:0] ms_retire_idx,
    input [4:0] ms_retire_set,
    input       ms_held_valid,
    input [5:0] ms_held_idx,
    input       mm_wb_freed,
    input       svc_set_left_valid,
    input [4:0] svc_set_left,

    // the requester slot checked, fixed for the whole trace
    input [5:0] requester
);

  `include "yl2_defs.vh"
  `include "yl2_tagpipe_func.vh"

  localparam SETS = 32;
  localparam REQ_SLOTS = YL2_SRCS * YL2_REQ_SLOTS;
  localparam SLOTS = REQ_SLOTS + YL2_CORES * YL2_EVICT_SLOTS;
  localparam [6:0] WAIT_BOUND = 7'd36;
  localparam [6:0] BUDGET_MAX = 7'd127;
  localparam [1:0] PHASE_QUEUED = 2'd0;
  localparam [1:0] PHASE_PIPE = 2'd1;
  localparam [1:0] PHASE_READY = 2'd3;

  reg first_cycle = 1'b1;
  always @(posedge clk) first_cycle <= 1'b0;
  always @(*) begin
    if (first_cycle) assume (!rst_n);
    else assume (rst_n);
  end

  // input queue as the bank wires it
  wire [  8:0] bk_req_credit;
  wire [  7:0] bk_evict_credit;
  wire         pick_valid_t0;
  wire [  5:0] pick_slot_t0;
  wire [ 61:0] pick_hdr_t0;
  wire         pick_evict_t0;
  wire         pick_ecc_replayed_t0;
  wire         pick_owner_t0;
  wire         pick_take_gntd_t0;
  wire         pick_take_gntn_t0;
  wire [SLOTS-1:0] occupied;
  wire         req_start;
  wire [  5:0] req_slot;
  wire         req_open;
  wire         req_beat;
  wire         evict_start;
  wire [  5:0] evict_slot;
  wire         evict_open;
  wire [SLOTS-1:0] ready_eligible;
  wire [SLOTS-1:0] queued_eligible;
  wire [SLOTS-1:0] owner;
  wire [SLOTS-1:0] replay_pick;
  wire [SLOTS-1:0] source_pick;
  wire [SLOTS-1:0] core_pick;

  yl2_tagpipe_slot #(
      .SETS  (SETS),
      .AMO_EN(1)
  ) u_slot (
      .clk                 (clk),
      .rst_n               (rst_n),
      .xb_req_valid        (xb_req_valid),
      .xb_req_hdr          (xb_req_hdr),
      .xb_req_last         (xb_req_last),
      .xb_evict_valid      (xb_evict_valid),
      .xb_evict_hdr        (xb_evict_hdr),
      .xb_evict_last       (xb_evict_last),
      .bk_req_credit       (bk_req_credit),
      .bk_evict_credit     (bk_evict_credit),
      .pick_enable_t0      (pick_enable_t0),
      .gntd_ok_t0          (gntd_ok_t0),
      .gntn_ok_t0          (gntn_ok_t0),
      .block_t0            (block_t0),
      .pick_valid_t0       (pick_valid_t0),
      .pick_slot_t0        (pick_slot_t0),
      .pick_hdr_t0         (pick_hdr_t0),
      .pick_evict_t0       (pick_evict_t0),
      .pick_ecc_replayed_t0(pick_ecc_replayed_t0),
      .pick_owner_t0       (pick_owner_t0),
      .pick_take_gntd_t0   (pick_take_gntd_t0),
      .pick_take_gntn_t0   (pick_take_gntn_t0),
      .done_valid_t3       (done_valid_t3),
      .done_slot_t3        (done_slot_t3),
      .done_action_t3      (done_action_t3),
      .done_wait_t3        (done_wait_t3),
      .done_entry_t3       (done_entry_t3),
      .done_ecc_t3         (done_ecc_t3),
      .done_owner_t3       (done_owner_t3),
      .ms_retire_valid     (ms_retire_valid),
      .ms_retire_idx       (ms_retire_idx),
      .ms_retire_set       (ms_retire_set),
      .ms_held_valid       (ms_held_valid),
      .ms_held_idx         (ms_held_idx),
      .mm_wb_freed         (mm_wb_freed),
      .svc_set_left_valid  (svc_set_left_valid),
      .svc_set_left        (svc_set_left),
      .occupied            (occupied),
      .req_start           (req_start),
      .req_slot            (req_slot),
      .req_open            (req_open),
      .req_beat            (req_beat),
      .evict_start         (evict_start),
      .evict_slot          (evict_slot),
      .evict_open          (evict_open),
      .ready_eligible      (ready_eligible),
      .queued_eligible     (queued_eligible),
      .owner               (owner),
      .replay_pick         (replay_pick),
      .source_pick         (source_pick),
      .core_pick           (core_pick)
  );

  yl2_tagpipe_age u_age (
      .clk            (clk),
      .rst_n          (rst_n),
      .occupied       (occupied),
      .req_start      (req_start),
      .req_slot       (req_slot),
      .evict_start    (evict_start),
      .evict_slot     (evict_slot),
      .ready_eligible (ready_eligible),
      .queued_eligible(queued_eligible),
      .owner          (owner),
      .replay_pick    (replay_pick),
      .source_pick    (source_pick),
      .core_pick      (core_pick)
  );

  // requester slot
  reg [5:0] requester_q;
  always @(posedge clk) requester_q <= requester;
  always @(*) begin
    if (!first_cycle) assume (requester == requester_q);
    assume (requester < REQ_SLOTS);
  end

  // lookups between T0 and T3
  reg       t1_valid_q;
  reg       t2_valid_q;
  reg       t3_valid_q;
  reg [5:0] t1_slot_q;
  reg [5:0] t2_slot_q;
  reg [5:0] t3_slot_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
      t3_valid_q <= 1'b0;
      t1_slot_q  <= 6'd0;
      t2_slot_q  <= 6'd0;
      t3_slot_q  <= 6'd0;
    end else begin
      t1_valid_q <= pick_valid_t0;
      t2_valid_q <= t1_valid_q;
      t3_valid_q <= t2_valid_q;
      t1_slot_q  <= pick_slot_t0;
      t2_slot_q  <= t1_slot_q;
      t3_slot_q  <= t2_slot_q;
    end
  end

  // T3 answers the lookup chosen three cycles earlier
  always @(*) begin
    assume (done_valid_t3 == t3_valid_q);
    assume (!done_valid_t3 || done_slot_t3 == t3_slot_q);
  end

  // only a request parks or replays as the requester of a held entry
  always @(*) begin
    assume (!(done_valid_t3 && done_owner_t3) || (done_action_t3 != ACT_FREE && done_slot_t3 < REQ_SLOTS));
  end

  // a message starts only on a credit, so its source has a free slot
  wire [3:0] req_source = xb_req_hdr[YL2_REQ_SRC_LSB+:YL2_SRC_W];
  wire [2:0] evict_core = xb_evict_hdr[YL2_REQ_SRC_LSB+:YL2_CORE_W];
  wire [63:0] occupied_wide = {{64 - SLOTS{1'b1}}, occupied};
  wire [3:0] source_slots = occupied_wide[{req_source, 2'b00}+:4];
  wire [1:0] core_slots = occupied_wide[REQ_SLOTS+{evict_core, 1'b0}+:2];
  always @(*) begin
    assume (!req_start || (req_source < YL2_SRCS && source_slots != 4'b1111));
    assume (!evict_start || core_slots != 2'b11);
  end

  // arrival order as stored, earlier[row * SLOTS + column] when column arrived before row
  wire [SLOTS*SLOTS-1:0] earlier;
  genvar row;
  genvar column;
  generate
    for (row = 0; row < SLOTS; row = row + 1) begin : gen_row
      for (column = 0; column < SLOTS; column = column + 1) begin : gen_column
        if (column < row) begin : gen_below
          assign earlier[row*SLOTS+column] = u_age.below[row][column];
        end else if (column > row) begin : gen_above
          assign earlier[row*SLOTS+column] = !u_age.below[column][row];
        end else begin : gen_self
          assign earlier[row*SLOTS+column] = 1'b0;
        end
      end
    end
  endgenerate

  wire [SLOTS-1:0] requester_row = earlier[requester*SLOTS+:SLOTS];
  wire [SLOTS-1:0] before_requester = occupied & requester_row;

  // The order task proves the facts that the other tasks assume, and the
  // lowest task proves the choice that the bound task assumes.
`ifdef CHECK_ORDER
  `define ORDER_FACT assert
`else
  `define ORDER_FACT assume
`endif
`ifdef CHECK_LOWEST
  `define LOWEST_FACT assert
`else
  `define LOWEST_FACT assume
`endif

  wire check = rst_n && !first_cycle;

  // slot records
  generate
    for (row = 0; row < SLOTS; row = row + 1) begin : gen_slot
      wire [1:0] phase = u_slot.phase[row];
      wire arrived = u_slot.arrived[row];

      always @(*) begin
        if (check) begin
          arrived_before_queue : `ORDER_FACT (!occupied[row] || phase == PHASE_QUEUED || arrived);
          owner_is_request : `ORDER_FACT (!owner[row] || (occupied[row] && row < REQ_SLOTS));
        end
      end
    end
  endgenerate

  // open messages and lookups in flight against the slots
  wire [5:0] req_open_slot = u_slot.req_open_slot;
  wire [5:0] evict_open_slot = u_slot.evict_open_slot;

  always @(*) begin
    if (check) begin
      request_open : `ORDER_FACT (!req_open || (req_open_slot < REQ_SLOTS && occupied[req_open_slot] &&
                                               !u_slot.arrived[req_open_slot] &&
                                               u_slot.phase[req_open_slot] == PHASE_QUEUED));
      eviction_open : `ORDER_FACT (!evict_open || (evict_open_slot >= REQ_SLOTS && evict_open_slot < SLOTS &&
                                                  occupied[evict_open_slot] && !u_slot.arrived[evict_open_slot] &&
                                                  u_slot.phase[evict_open_slot] == PHASE_QUEUED));
      t1_in_flight : `ORDER_FACT (!t1_valid_q || (t1_slot_q < SLOTS && occupied[t1_slot_q] &&
                                                 u_slot.phase[t1_slot_q] == PHASE_PIPE));
      t2_in_flight : `ORDER_FACT (!t2_valid_q || (t2_slot_q < SLOTS && occupied[t2_slot_q] &&
                                                 u_slot.phase[t2_slot_q] == PHASE_PIPE));
      t3_in_flight : `ORDER_FACT (!t3_valid_q || (t3_slot_q < SLOTS && occupied[t3_slot_q] &&
                                                 u_slot.phase[t3_slot_q] == PHASE_PIPE));
      lookups_apart : `ORDER_FACT ((!t1_valid_q || !t2_valid_q || t1_slot_q != t2_slot_q) &&
                                  (!t1_valid_q || !t3_valid_q || t1_slot_q != t3_slot_q) &&
                                  (!t2_valid_q || !t3_valid_q || t2_slot_q != t3_slot_q));
    end
  end

  // No three request slots arrived in a circle. Eviction slots never hold the
  // mark, so the choice among held requesters needs the request slots only.
  genvar first;
  genvar second;
  genvar third;
  generate
    for (first = 2; first < REQ_SLOTS; first = first + 1) begin : gen_first
      for (second = 1; second < first; second = second + 1) begin : gen_second
        for (third = 0; third < second; third = third + 1) begin : gen_third
          wire first_second = earlier[first*SLOTS+second];
          wire second_third = earlier[second*SLOTS+third];
          wire first_third = earlier[first*SLOTS+third];
          always @(*) begin
            if (check && occupied[first] && occupied[second] && occupied[third]) begin
              order_transitive : `ORDER_FACT (first_second != second_third || first_third == first_second);
            end
          end
        end
      end
    end
  endgenerate

  // counted cycles and the budget of the wait
  wire waiting = occupied[requester] && owner[requester] && u_slot.phase[requester] == PHASE_READY;
  wire counted = pick_enable_t0 && !block_t0[requester[5:2]];
  wire chosen = pick_valid_t0 && pick_slot_t0 == requester;
  wire kept = done_valid_t3 && owner[done_slot_t3] && done_owner_t3;
  wire marked = done_valid_t3 && !owner[done_slot_t3] && done_owner_t3 && before_requester[done_slot_t3];
  wire [6:0] extra = {6'd0, kept || marked};

  reg [6:0] budget_q;
  wire [6:0] raised = (budget_q > BUDGET_MAX - extra) ? BUDGET_MAX : budget_q + extra;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) budget_q <= WAIT_BOUND;
    else if (waiting && !chosen) budget_q <= raised - {6'd0, counted};
    else budget_q <= WAIT_BOUND;
  end

  // the choice while the requester waits
  wire ahead_ready = owner[pick_slot_t0] && before_requester[pick_slot_t0] &&
      u_slot.phase[pick_slot_t0] == PHASE_READY;

`ifndef CHECK_ORDER
  always @(*) begin
    if (check) begin
      oldest_held_first : `LOWEST_FACT (!(waiting && counted) || (pick_valid_t0 && (chosen || ahead_ready)));
    end
  end
`endif

  // Held requesters ahead of the checked one with no lookup in flight. The
  // count is summed as a tree, which the induction step solves far faster
  // than a chain.
  wire [REQ_SLOTS-1:0] ahead_set;
  genvar member;
  generate
    for (member = 0; member < REQ_SLOTS; member = member + 1) begin : gen_ahead
      assign ahead_set[member] = before_requester[member] && owner[member] &&
          u_slot.phase[member] != PHASE_PIPE;
    end
  endgenerate

  wire [2:0] group_count[0:8];
  wire [3:0] pair_count[0:3];
  wire [4:0] quad_count[0:1];
  genvar group;
  generate
    for (group = 0; group < 9; group = group + 1) begin : gen_group
      assign group_count[group] = {2'd0, ahead_set[4*group]} + {2'd0, ahead_set[4*group+1]} +
          {2'd0, ahead_set[4*group+2]} + {2'd0, ahead_set[4*group+3]};
    end
    for (group = 0; group < 4; group = group + 1) begin : gen_pair_count
      assign pair_count[group] = {1'b0, group_count[2*group]} + {1'b0, group_count[2*group+1]};
    end
    for (group = 0; group < 2; group = group + 1) begin : gen_quad_count
      assign quad_count[group] = {1'b0, pair_count[2*group]} + {1'b0, pair_count[2*group+1]};
    end
  endgenerate
  wire [6:0] ahead_count = {1'b0, quad_count[0]} + {1'b0, quad_count[1]} + {4'd0, group_count[8]};

`ifdef CHECK_BOUND
  always @(*) begin
    if (check) begin
      release_in_time : assert (!(waiting && counted && budget_q <= 7'd1) || chosen);

      budget_covers_ahead : assert (!waiting || budget_q >= ahead_count + 7'd1);
      budget_idle : assert (waiting || budget_q == WAIT_BOUND);
    end
  end

  // waits the assumptions must leave reachable
`ifdef CHECK_COVER
  reg [REQ_SLOTS-1:0] passed_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) passed_q <= {REQ_SLOTS{1'b0}};
    else if (!waiting || chosen) passed_q <= {REQ_SLOTS{1'b0}};
    else if (pick_valid_t0 && ahead_ready) passed_q <= passed_q | ({{REQ_SLOTS - 1{1'b0}}, 1'b1} << pick_slot_t0);
  end

  always @(*) begin
    if (check) begin
      chosen_after_two : cover (waiting && chosen && budget_q <= WAIT_BOUND - 7'd2);
      parked_ahead_kept : cover (waiting && kept && done_action_t3 == ACT_PARK && before_requester[done_slot_t3]);
      marked_ahead : cover (waiting && marked);
      passed_twice : cover (waiting && pick_valid_t0 && ahead_ready && passed_q[pick_slot_t0]);
    end
  end
`endif
`endif

endmodule
